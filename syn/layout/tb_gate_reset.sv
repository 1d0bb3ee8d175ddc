// the synthesized netlist from unknown state: after the shortest reset every control output is known
module tb_gate_reset;

  localparam int NumChannels = 4;
  localparam int NumSpares = 2;
  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int NumWrappers = 4;
  localparam int ResetCycles = 2;
  localparam int WatchCycles = 5000;
  localparam int ApbWaitMax = 64;
  localparam logic [11:0] IdOffset = 12'h000;

  logic clk;
  logic rst_n;
  logic [NumChannels-1:0] evt_valid;
  logic [NumChannels-1:0][11:0] evt_bin;
  logic [NumChannels-1:0][2:0] evt_fine;
  logic [NumChannels-1:0] slot_start;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [127:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [3:0] m_axis_tid;
  logic [36:0] m_axis_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [1:0] fault;
  logic irq;
  logic fuse_req;
  logic [6:0] fuse_addr;
  logic fuse_ack;
  logic [15:0] fuse_data;
  logic boot_done;
  logic [NumBanks-1:0] bank_pwr_req;
  logic [NumBanks-1:0] bank_pwr_ret;
  logic mtb_valid;
  logic [NumWrappers-1:0] mtb_own;

  int cycle;
  int errors;
  int reads;

  pcs_mbist #(
      .NumChannels(NumChannels),
      .NumSpares  (NumSpares)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .evt_valid_i   (evt_valid),
      .evt_bin_i     (evt_bin),
      .evt_fine_i    (evt_fine),
      .slot_start_i  (slot_start),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .fault_o       (fault),
      .irq_o         (irq),
      .fuse_req_o    (fuse_req),
      .fuse_addr_o   (fuse_addr),
      .fuse_ack_i    (fuse_ack),
      .fuse_data_i   (fuse_data),
      .boot_test_i   (1'b0),
      .boot_done_o   (boot_done),
      .bank_pwr_req_o(bank_pwr_req),
      .bank_pwr_ret_o(bank_pwr_ret),
      .bank_pwr_ack_i('0),
      .mtb_valid_o   (mtb_valid),
      .mtb_id_o      (),
      .mtb_op_o      (),
      .mtb_addr_o    (),
      .mtb_wdata_o   (),
      .mtb_keep_o    (),
      .mtb_own_o     (mtb_own),
      .mtb_ack_i     ('0),
      .mtb_rvalid_i  ('0),
      .mtb_rdata_i   ('0),
      .mtb_err_i     ('0)
  );

  // fuse macro: every word an unused record, acknowledged in the cycle after the request
  always @(posedge clk) begin
    fuse_ack  <= fuse_req === 1'b1 && fuse_ack !== 1'b1;
    fuse_data <= pcs_pkg::fuse_record(fuse_addr, pcs_pkg::FuseKindUnused, '0);
  end

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  logic read_ends;
  assign read_ends = pready === 1'b1 && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0;

  // control outputs, checked from the last reset edge on
  always @(negedge clk) begin
    if (cycle >= ResetCycles) begin
      if ($isunknown({fault, irq, m_axis_tvalid, pready, pslverr, fuse_req, boot_done})) begin
        errors++;
        if (errors <= 10) begin
          $error(
              "cycle %0d: unknown control output: fault_o %b irq_o %b tvalid %b pready %b pslverr %b fuse_req_o %b boot_done_o %b",
              cycle, fault, irq, m_axis_tvalid, pready, pslverr, fuse_req, boot_done);
        end
      end
      if ($isunknown({mtb_valid, mtb_own})) begin
        errors++;
        if (errors <= 10) begin
          $error("cycle %0d: unknown test bus output: mtb_valid_o %b mtb_own_o %b", cycle,
                 mtb_valid, mtb_own);
        end
      end
      if ($isunknown({bank_pwr_req, bank_pwr_ret})) begin
        errors++;
        if (errors <= 10) begin
          $error("cycle %0d: unknown power output: bank_pwr_req_o %b bank_pwr_ret_o %b", cycle,
                 bank_pwr_req, bank_pwr_ret);
        end
      end
      if (fuse_req === 1'b1 && $isunknown(fuse_addr)) begin
        errors++;
        $error("cycle %0d: fuse request with an unknown address", cycle);
      end
      if (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tlast, m_axis_tid})) begin
        errors++;
        $error("cycle %0d: stream beat with unknown tlast or tid", cycle);
      end
      if (read_ends && $isunknown(prdata)) begin
        errors++;
        $error("cycle %0d: APB read data unknown", cycle);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // APB reads of the identification register from the first cycle after reset
  task automatic apb_read(input logic [11:0] address);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    for (int wait_cycles = 0; wait_cycles < ApbWaitMax; wait_cycles++) begin
      @(posedge clk);
      if (pready === 1'b1) begin
        reads++;
        break;
      end
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    evt_valid = '0;
    evt_bin = '0;
    evt_fine = '0;
    slot_start = '0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    fuse_ack = 1'b0;
    fuse_data = '0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) begin
      apb_read(IdOffset);
    end
    while (cycle < ResetCycles + WatchCycles) begin
      m_axis_tready <= ($urandom_range(0, 3) != 0);
      @(posedge clk);
    end
    if (reads != 4) begin
      errors++;
      $error("%0d of 4 APB reads completed", reads);
    end
    if (errors == 0) begin
      $display("PASS gate_reset: control outputs known for %0d cycles after a %0d-cycle reset",
               WatchCycles, ResetCycles);
    end else begin
      $error("FAIL gate_reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
