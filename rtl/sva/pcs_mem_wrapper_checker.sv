module pcs_mem_wrapper_checker #(
    parameter  int unsigned Words     = 1024,
    parameter  int unsigned Width     = 64,
    parameter  int unsigned RowWords  = 32,
    parameter  int unsigned Number    = 0,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               rd_en_i,
    input logic               [AddrWidth-1:0] rd_addr_i,
    input logic               [    Width-1:0] rd_data_o,
    input logic                               rd_error_o,
    input logic                               wr_en_i,
    input logic               [AddrWidth-1:0] wr_addr_i,
    input logic               [    Width-1:0] wr_data_i,
    input logic                               test_req_o,
    input logic                               test_ack_i,
    input logic                               owned_o,
    input logic                               lost_o,
    input logic                               lost_clear_i,
    input logic                               mtb_valid_i,
    input pcs_pkg::mtb_id_t                   mtb_id_i,
    input pcs_pkg::mtb_op_e                   mtb_op_i,
    input pcs_pkg::mtb_addr_t                 mtb_addr_i,
    input pcs_pkg::mtb_data_t                 mtb_wdata_i,
    input logic                               mtb_keep_i,
    input logic                               mtb_own_i,
    input logic                               mtb_ack_o,
    input logic                               mtb_rvalid_o,
    input pcs_pkg::mtb_data_t                 mtb_rdata_o,
    input pcs_pkg::mtb_err_t                  mtb_err_o,
    input logic                               ram_rd_en,
    input logic               [AddrWidth-1:0] ram_rd_addr,
    input logic               [      Width:0] ram_rd_data,
    input logic                               ram_wr_en,
    input logic               [AddrWidth-1:0] ram_wr_addr,
    input logic               [      Width:0] ram_wr_data
);

  localparam int unsigned StoreWidth = Width + 1;
  localparam int unsigned WordsLog2 = $clog2(Words);
  localparam int unsigned RowLog2 = $clog2(RowWords);
  localparam pcs_pkg::mtb_data_t Descriptor = pcs_pkg::wrap_descriptor(
      pcs_pkg::WrapLog2Width'(WordsLog2),
      pcs_pkg::WrapWidthWidth'(Width),
      pcs_pkg::WrapLog2Width'(RowLog2),
      pcs_pkg::mtb_id_t'(Number)
  );

  // checking starts after the first reset edge; these flags need a start value
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  bit past_valid = 1'b0;
  bit checking = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
    past_valid <= rst_ni && reset_seen;
    checking   <= reset_seen;
  end

  // own copy of the bus input register
  logic               valid_q;
  pcs_pkg::mtb_id_t   id_q;
  pcs_pkg::mtb_op_e   op_q;
  // address bits above the word count and data bits above the check bit are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pcs_pkg::mtb_addr_t addr_q;
  pcs_pkg::mtb_data_t wdata_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               keep_q;
  logic               own_q;

  always @(posedge clk_i) begin
    valid_q <= rst_ni && mtb_valid_i;
    id_q    <= mtb_id_i;
    op_q    <= mtb_op_i;
    addr_q  <= mtb_addr_i;
    wdata_q <= mtb_wdata_i;
    keep_q  <= mtb_keep_i;
    own_q   <= mtb_own_i;
  end

  // ownership as seen at the ports, and the test operations it lets through
  logic owned;
  logic addressed;
  logic test_read;
  logic test_write;
  logic test_descriptor;
  logic test_release;
  logic user_access;
  logic same_word;

  assign owned = rst_ni && owned_o;
  assign addressed = owned && valid_q && (id_q == pcs_pkg::mtb_id_t'(Number));
  assign test_read = addressed && (op_q == pcs_pkg::MtbRead);
  assign test_write = addressed && (op_q == pcs_pkg::MtbWrite);
  assign test_descriptor = addressed && (op_q == pcs_pkg::MtbDescriptor);
  assign test_release = addressed && (op_q == pcs_pkg::MtbRelease);
  assign user_access = rd_en_i || wr_en_i;
  assign same_word = rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i);

  // test writes of this grant, the block's request seen low since the reset, and a grant
  // ended by a release or a dropped acknowledge while the block's request stays high
  logic written_q;
  logic own_low_seen_q;
  logic ended_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      own_low_seen_q <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      if (!owned) begin
        written_q <= 1'b0;
      end else if (test_write) begin
        written_q <= 1'b1;
      end
      if (!own_q && past_valid) begin
        own_low_seen_q <= 1'b1;
      end
      if (!own_q) begin
        ended_q <= 1'b0;
      end else if (owned && (!test_ack_i || test_release)) begin
        ended_q <= 1'b1;
      end
    end
  end

  // ownership, one cycle after the request and the acknowledge are both high
  a_ack_is_owned :
  assert property (@(posedge clk_i) disable iff (!checking) mtb_ack_o == owned_o);

  a_owned_with_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned_o |-> test_req_o);

  a_owned_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $rose(
      owned_o
  ) |-> $past(
      test_req_o && test_ack_i && own_q
  ));

  a_owned_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      test_req_o && !owned_o && test_ack_i && own_q |=> owned_o);

  a_owned_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owned_o && test_ack_i && own_q && !test_release |=> owned_o);

  a_owned_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owned_o && (!test_ack_i || !own_q || test_release) |=> !owned_o && !test_req_o);

  a_request_after_ack_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $rose(
      test_req_o
  ) |-> $past(
      !test_ack_i && own_q
  ));

  a_request_after_own_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_req_o |-> own_low_seen_q);

  a_no_regrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ended_q |-> !test_req_o);

  // the array on one side only
  a_user_side :
  assert property (@(posedge clk_i) disable iff (!checking) !owned |-> ram_rd_en == (rst_ni && rd_en_i) &&
      ram_wr_en == (rst_ni && wr_en_i));

  a_user_addresses :
  assert property (@(posedge clk_i) disable iff (!checking) !owned |-> (!ram_rd_en || ram_rd_addr == rd_addr_i) &&
      (!ram_wr_en || ram_wr_addr == wr_addr_i));

  a_user_check_bit :
  assert property (@(posedge clk_i) disable iff (!checking) !owned && ram_wr_en |-> ram_wr_data == {
    (^wr_data_i) ^ (^wr_addr_i), wr_data_i
  });

  a_test_side :
  assert property (@(posedge clk_i) disable iff (!checking) owned |-> ram_rd_en == test_read && ram_wr_en == test_write);

  a_test_operands :
  assert property (@(posedge clk_i) disable iff (!checking) owned |->
      (!ram_rd_en || ram_rd_addr == addr_q[AddrWidth-1:0]) &&
      (!ram_wr_en || (ram_wr_addr == addr_q[AddrWidth-1:0] &&
       ram_wr_data == wdata_q[StoreWidth-1:0])));

  a_one_operation :
  assert property (@(posedge clk_i) disable iff (!checking) !(ram_rd_en && ram_wr_en && owned));

  a_owned_access_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned && user_access |=> mtb_err_o[
      pcs_pkg::MtbErrOwnedAccess]);

  a_owned_access_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && mtb_err_o[
      pcs_pkg::MtbErrOwnedAccess] |-> $past(
      owned && user_access
  ));

  a_owned_read_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned && rd_en_i |=> rd_data_o == '0 &&
      !rd_error_o);

  // functional read check
  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owned && rd_en_i && !same_word |=>
      rd_data_o == ram_rd_data[Width-1:0] && rd_error_o == ((^ram_rd_data) ^ $past(
      ^rd_addr_i
  )));

  a_same_word_unchecked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_word |=> !rd_error_o);

  a_read_error_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && rd_error_o |-> $past(
      !owned && rd_en_i
  ));

  a_read_error_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_error_o |=> mtb_err_o[pcs_pkg::MtbErrReadCheck]);

  a_read_error_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && mtb_err_o[
      pcs_pkg::MtbErrReadCheck] |-> $past(
      rd_error_o
  ));

  // responses two cycles after the operation, so in request order
  a_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_read || test_descriptor |=> ##1
      mtb_rvalid_o);

  a_response_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mtb_rvalid_o |-> $past(
      test_read || test_descriptor, 2
  ));

  a_descriptor_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_descriptor |=> ##1
      mtb_rdata_o == Descriptor);

  a_read_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_read |=> ##1 mtb_rdata_o == $past(
      pcs_pkg::MtbDataWidth'(ram_rd_data)
  ));

  // contents lost
  a_lost_reset :
  assert property (@(posedge clk_i) !rst_ni |=> lost_o);

  a_lost_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_release && !keep_q |=> lost_o);

  a_lost_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned && (written_q || test_write) &&
      !test_release && (!test_ack_i || !own_q) |=> lost_o);

  a_lost_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_o && !lost_clear_i |=> lost_o);

  a_lost_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $rose(
      lost_o
  ) |-> $past(
      (test_release && !keep_q) || (owned && (written_q || test_write) && !test_release &&
      (!test_ack_i || !own_q))
  ));

  // reachability
  c_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(owned_o));

  c_release_keep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_release && keep_q && written_q);

  c_ack_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) owned && !test_ack_i && own_q && written_q);

  c_withdrawn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) owned && !own_q && written_q);

  c_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_error_o);

endmodule

bind pcs_mem_wrapper pcs_mem_wrapper_checker #(
    .Words   (Words),
    .Width   (Width),
    .RowWords(RowWords),
    .Number  (Number)
) u_pcs_mem_wrapper_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_en_i     (rd_en_i),
    .rd_addr_i   (rd_addr_i),
    .rd_data_o   (rd_data_o),
    .rd_error_o  (rd_error_o),
    .wr_en_i     (wr_en_i),
    .wr_addr_i   (wr_addr_i),
    .wr_data_i   (wr_data_i),
    .test_req_o  (test_req_o),
    .test_ack_i  (test_ack_i),
    .owned_o     (owned_o),
    .lost_o      (lost_o),
    .lost_clear_i(lost_clear_i),
    .mtb_valid_i (mtb_valid_i),
    .mtb_id_i    (mtb_id_i),
    .mtb_op_i    (mtb_op_i),
    .mtb_addr_i  (mtb_addr_i),
    .mtb_wdata_i (mtb_wdata_i),
    .mtb_keep_i  (mtb_keep_i),
    .mtb_own_i   (mtb_own_i),
    .mtb_ack_o   (mtb_ack_o),
    .mtb_rvalid_o(mtb_rvalid_o),
    .mtb_rdata_o (mtb_rdata_o),
    .mtb_err_o   (mtb_err_o),
    .ram_rd_en   (ram_rd_en),
    .ram_rd_addr (ram_rd_addr),
    .ram_rd_data (ram_rd_data),
    .ram_wr_en   (ram_wr_en),
    .ram_wr_addr (ram_wr_addr),
    .ram_wr_data (ram_wr_data)
);
