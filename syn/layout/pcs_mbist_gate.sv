// the synthesized netlist under the parameters of the RTL top, for the top-level testbench
module pcs_mbist #(
    parameter int unsigned NumChannels = 4,
    parameter int unsigned NumSpares = 2,
    parameter int unsigned NumWrappers = 4,
    parameter logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapLog2Width-1:0] WrapWordsLog2 = {
      4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd12, 4'd8, 4'd10
    },
    parameter logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapWidthWidth-1:0] WrapWidth = {
      7'd8, 7'd8, 7'd8, 7'd8, 7'd48, 7'd16, 7'd32, 7'd64
    },
    parameter logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapLog2Width-1:0] WrapRowLog2 = {
      4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd6, 4'd4, 4'd5
    },
    localparam int unsigned WrapPorts = (NumWrappers > 0) ? NumWrappers : 1,
    localparam int unsigned FineWidth = NumChannels * pcs_pkg::FineTimeWidth,
    localparam int unsigned BeatUserWidth = pcs_pkg::SlotSeqWidth + 1 + pcs_pkg::BinMapWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // tdc events
    input logic [NumChannels-1:0]                        evt_valid_i,
    input logic [NumChannels-1:0][pcs_pkg::BinWidth-1:0] evt_bin_i,
    input logic [  FineWidth-1:0]                        evt_fine_i,
    input logic [NumChannels-1:0]                        slot_start_i,

    // readout stream
    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic [            127:0] m_axis_tdata,
    output logic                     m_axis_tlast,
    output logic [              3:0] m_axis_tid,
    output logic [BeatUserWidth-1:0] m_axis_tuser,

    // apb4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // safety
    output logic [1:0] fault_o,
    output logic       irq_o,

    // fuse macro and boot
    output logic                              fuse_req_o,
    output logic [pcs_pkg::FuseAddrWidth-1:0] fuse_addr_o,
    input  logic                              fuse_ack_i,
    input  logic [pcs_pkg::FuseDataWidth-1:0] fuse_data_i,
    input  logic                              boot_test_i,
    output logic                              boot_done_o,

    // bank power handshakes
    output logic [2*NumChannels+NumSpares-1:0] bank_pwr_req_o,
    output logic [2*NumChannels+NumSpares-1:0] bank_pwr_ret_o,
    input  logic [2*NumChannels+NumSpares-1:0] bank_pwr_ack_i,

    // memory test bus to the wrappers
    output logic mtb_valid_o,
    output logic [pcs_pkg::MtbIdWidth-1:0] mtb_id_o,
    output logic [1:0] mtb_op_o,
    output logic [pcs_pkg::MtbAddrWidth-1:0] mtb_addr_o,
    output logic [pcs_pkg::MtbDataWidth-1:0] mtb_wdata_o,
    output logic mtb_keep_o,
    output logic [WrapPorts-1:0] mtb_own_o,
    input logic [WrapPorts-1:0] mtb_ack_i,
    input logic [WrapPorts-1:0] mtb_rvalid_i,
    input logic [WrapPorts-1:0][pcs_pkg::MtbDataWidth-1:0] mtb_rdata_i,
    input logic [WrapPorts-1:0][pcs_pkg::MtbErrWidth-1:0] mtb_err_i
);

  // the netlist is built for the layout size alone, with the default wrappers
  localparam int unsigned NetlistChannels = 4;
  localparam int unsigned NetlistSpares = 2;
  localparam int unsigned NetlistWrappers = 4;
  localparam logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapLog2Width-1:0] NetlistWordsLog2 = {
    4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd12, 4'd8, 4'd10
  };
  localparam logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapWidthWidth-1:0] NetlistWidth = {
    7'd8, 7'd8, 7'd8, 7'd8, 7'd48, 7'd16, 7'd32, 7'd64
  };
  localparam logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapLog2Width-1:0] NetlistRowLog2 = {
    4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd6, 4'd4, 4'd5
  };

  initial begin
    if (NumChannels != NetlistChannels || NumSpares != NetlistSpares) begin
      $fatal(1, "the netlist has %0d channels and %0d spares, the testbench asks for %0d and %0d",
             NetlistChannels, NetlistSpares, NumChannels, NumSpares);
    end
    if (NumWrappers != NetlistWrappers || WrapWordsLog2 != NetlistWordsLog2 ||
        WrapWidth != NetlistWidth || WrapRowLog2 != NetlistRowLog2) begin
      $fatal(
          1,
          "the netlist has the default %0d wrappers, the testbench asks for %0d or another geometry",
          NetlistWrappers, NumWrappers);
    end
  end

  pcs_mbist_netlist u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .evt_valid_i   (evt_valid_i),
      .evt_bin_i     (evt_bin_i),
      .evt_fine_i    (evt_fine_i),
      .slot_start_i  (slot_start_i),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .fault_o       (fault_o),
      .irq_o         (irq_o),
      .fuse_req_o    (fuse_req_o),
      .fuse_addr_o   (fuse_addr_o),
      .fuse_ack_i    (fuse_ack_i),
      .fuse_data_i   (fuse_data_i),
      .boot_test_i   (boot_test_i),
      .boot_done_o   (boot_done_o),
      .bank_pwr_req_o(bank_pwr_req_o),
      .bank_pwr_ret_o(bank_pwr_ret_o),
      .bank_pwr_ack_i(bank_pwr_ack_i),
      .mtb_valid_o   (mtb_valid_o),
      .mtb_id_o      (mtb_id_o),
      .mtb_op_o      (mtb_op_o),
      .mtb_addr_o    (mtb_addr_o),
      .mtb_wdata_o   (mtb_wdata_o),
      .mtb_keep_o    (mtb_keep_o),
      .mtb_own_o     (mtb_own_o),
      .mtb_ack_i     (mtb_ack_i),
      .mtb_rvalid_i  (mtb_rvalid_i),
      .mtb_rdata_i   (mtb_rdata_i),
      .mtb_err_i     (mtb_err_i)
  );

endmodule
