module pcs_mem_wrapper #(
    parameter  int unsigned Words     = 1024,
    parameter  int unsigned Width     = 64,
    parameter  int unsigned RowWords  = 32,
    parameter  int unsigned Number    = 0,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               rd_en_i,
    input  logic               [AddrWidth-1:0] rd_addr_i,
    output logic               [    Width-1:0] rd_data_o,
    output logic                               rd_error_o,
    input  logic                               wr_en_i,
    input  logic               [AddrWidth-1:0] wr_addr_i,
    input  logic               [    Width-1:0] wr_data_i,
    output logic                               test_req_o,
    input  logic                               test_ack_i,
    output logic                               owned_o,
    output logic                               lost_o,
    input  logic                               lost_clear_i,
    input  logic                               mtb_valid_i,
    input  pcs_pkg::mtb_id_t                   mtb_id_i,
    input  pcs_pkg::mtb_op_e                   mtb_op_i,
    input  pcs_pkg::mtb_addr_t                 mtb_addr_i,
    input  pcs_pkg::mtb_data_t                 mtb_wdata_i,
    input  logic                               mtb_keep_i,
    input  logic                               mtb_own_i,
    output logic                               mtb_ack_o,
    output logic                               mtb_rvalid_o,
    output pcs_pkg::mtb_data_t                 mtb_rdata_o,
    output pcs_pkg::mtb_err_t                  mtb_err_o
);

  localparam int unsigned StoreWidth = Width + 1;
  localparam pcs_pkg::mtb_id_t WrapperId = pcs_pkg::mtb_id_t'(Number);
  localparam pcs_pkg::mem_id_t MemId = pcs_pkg::MemIdWrapperBase + pcs_pkg::mem_id_t'(Number);
  localparam int unsigned WordsLog2 = $clog2(Words);
  localparam int unsigned RowLog2 = $clog2(RowWords);
  localparam pcs_pkg::mtb_data_t Descriptor = pcs_pkg::wrap_descriptor(
      pcs_pkg::WrapLog2Width'(WordsLog2),
      pcs_pkg::WrapWidthWidth'(Width),
      pcs_pkg::WrapLog2Width'(RowLog2),
      WrapperId
  );

  // ownership states: wait for the request low, idle, request passed to the user
  typedef enum logic [1:0] {
    OwnWait  = 2'd0,
    OwnIdle  = 2'd1,
    OwnGrant = 2'd2
  } own_state_e;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [StoreWidth-1:0] store_t;

  // bus input register
  logic               bus_valid_q;
  pcs_pkg::mtb_id_t   bus_id_q;
  pcs_pkg::mtb_op_e   bus_op_q;
  // address bits above the word count and data bits above the check bit are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pcs_pkg::mtb_addr_t bus_addr_q;
  pcs_pkg::mtb_data_t bus_wdata_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               bus_keep_q;
  logic               bus_own_q;

  // the request reads as high out of reset, so only a real low ends the wait after a reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bus_valid_q <= 1'b0;
      bus_own_q   <= 1'b1;
    end else begin
      bus_valid_q <= mtb_valid_i;
      bus_own_q   <= mtb_own_i;
    end
  end

  always_ff @(posedge clk_i) begin
    bus_id_q    <= mtb_id_i;
    bus_op_q    <= mtb_op_i;
    bus_addr_q  <= mtb_addr_i;
    bus_wdata_q <= mtb_wdata_i;
    bus_keep_q  <= mtb_keep_i;
  end

  // ownership
  own_state_e state_q;
  own_state_e state_next;
  logic       req_q;
  logic       owned_q;
  logic       owned_next;
  logic       written_q;
  logic       lost_q;

  // test operation decode
  logic       test_op;
  logic       test_read;
  logic       test_write;
  logic       test_descriptor;
  logic       test_release;

  assign test_op = rst_ni && owned_q && bus_valid_q && (bus_id_q == WrapperId);
  assign test_read = test_op && (bus_op_q == pcs_pkg::MtbRead);
  assign test_write = test_op && (bus_op_q == pcs_pkg::MtbWrite);
  assign test_descriptor = test_op && (bus_op_q == pcs_pkg::MtbDescriptor);
  assign test_release = test_op && (bus_op_q == pcs_pkg::MtbRelease);

  // a new request to the user needs the acknowledge low in that cycle, so a late acknowledge
  // from a withdrawn request never completes the next one; a grant ends at the release, at a
  // fall of the request, or at a fall of the acknowledge once owned, and after a release or a
  // dropped acknowledge the request must fall before the next grant, so that operations
  // still on their way never reach a later grant
  always_comb begin
    state_next = state_q;
    if (state_q == OwnGrant) begin
      if (!bus_own_q) begin
        state_next = OwnIdle;
      end else if (test_release || (owned_q && !test_ack_i)) begin
        state_next = OwnWait;
      end
    end else if (state_q == OwnIdle) begin
      if (bus_own_q && !test_ack_i) begin
        state_next = OwnGrant;
      end
    end else begin
      state_next = bus_own_q ? OwnWait : OwnIdle;
    end
  end

  assign owned_next = (state_q == OwnGrant) && (state_next == OwnGrant) && test_ack_i;

  // contents lost: a release without keep, or the array leaving the test port after a test
  // write of this grant other than by a release with keep
  logic leave;
  logic lost_set;

  assign leave = owned_q && !owned_next && !(test_release && bus_keep_q);
  assign lost_set = (test_release && !bus_keep_q) || (leave && (written_q || test_write));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= OwnWait;
      req_q     <= 1'b0;
      owned_q   <= 1'b0;
      written_q <= 1'b0;
      lost_q    <= 1'b1;
    end else begin
      state_q   <= state_next;
      req_q     <= (state_next == OwnGrant);
      owned_q   <= owned_next;
      written_q <= owned_next && (written_q || test_write);
      lost_q    <= lost_set || (lost_q && !lost_clear_i);
    end
  end

  assign test_req_o = req_q;
  assign owned_o = owned_q;
  assign lost_o = lost_q;

  // user side, performed unless owned and never in reset; a read that meets a write of the
  // same word returns undefined data, so it is not checked
  logic   user_read;
  logic   user_check;
  logic   user_write;
  logic   user_blocked;
  store_t user_wdata;

  assign user_read = rst_ni && !owned_q && rd_en_i;
  assign user_check = user_read && !(wr_en_i && (wr_addr_i == rd_addr_i));
  assign user_write = rst_ni && !owned_q && wr_en_i;
  assign user_blocked = rst_ni && owned_q && (rd_en_i || wr_en_i);
  assign user_wdata = {(^wr_data_i) ^ (^wr_addr_i), wr_data_i};

  // array ports, one multiplexer level on the owner
  logic   ram_rd_en;
  addr_t  ram_rd_addr;
  store_t ram_rd_data;
  logic   ram_wr_en;
  addr_t  ram_wr_addr;
  store_t ram_wr_data;

  always_comb begin
    if (owned_q) begin
      ram_rd_en   = test_read;
      ram_rd_addr = bus_addr_q[AddrWidth-1:0];
      ram_wr_en   = test_write;
      ram_wr_addr = bus_addr_q[AddrWidth-1:0];
      ram_wr_data = bus_wdata_q[StoreWidth-1:0];
    end else begin
      ram_rd_en   = user_read;
      ram_rd_addr = rd_addr_i;
      ram_wr_en   = user_write;
      ram_wr_addr = wr_addr_i;
      ram_wr_data = user_wdata;
    end
  end

  pcs_ram_1r1w #(
      .Words(Words),
      .Width(StoreWidth),
      .MemId(MemId)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // read stage: who read in the last cycle, and the parity of the user's read address
  logic user_read_q;
  logic user_check_q;
  logic user_parity_q;
  logic test_read_q;
  logic descriptor_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      user_read_q  <= 1'b0;
      user_check_q <= 1'b0;
      test_read_q  <= 1'b0;
      descriptor_q <= 1'b0;
    end else begin
      user_read_q  <= user_read;
      user_check_q <= user_check;
      test_read_q  <= test_read;
      descriptor_q <= test_descriptor;
    end
  end

  always_ff @(posedge clk_i) begin
    user_parity_q <= ^rd_addr_i;
  end

  // functional read check on the way out to the user
  logic read_error;

  assign read_error = user_check_q && ((^ram_rd_data) ^ user_parity_q);
  assign rd_data_o  = user_read_q ? ram_rd_data[Width-1:0] : '0;
  assign rd_error_o = read_error;

  // bus output register, responses in the order of the operations
  logic               ack_q;
  logic               rvalid_q;
  pcs_pkg::mtb_data_t rdata_q;
  pcs_pkg::mtb_err_t  err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q    <= 1'b0;
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      err_q    <= '0;
    end else begin
      ack_q    <= owned_next;
      rvalid_q <= test_read_q || descriptor_q;
      if (descriptor_q) begin
        rdata_q <= Descriptor;
      end else if (test_read_q) begin
        rdata_q <= pcs_pkg::MtbDataWidth'(ram_rd_data);
      end else begin
        rdata_q <= '0;
      end
      err_q[pcs_pkg::MtbErrOwnedAccess] <= user_blocked;
      err_q[pcs_pkg::MtbErrReadCheck]   <= read_error;
    end
  end

  assign mtb_ack_o = ack_q;
  assign mtb_rvalid_o = rvalid_q;
  assign mtb_rdata_o = rdata_q;
  assign mtb_err_o = err_q;

endmodule
