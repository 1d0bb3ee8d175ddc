module pcs_wrap_test_checker
  import pcs_pkg::*;
#(
    parameter  int unsigned NumWrappers = 4,
    localparam int unsigned IdWidth     = (NumWrappers > 1) ? $clog2(NumWrappers) : 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            mtb_valid_o,
    input mtb_id_t                         mtb_id_o,
    input mtb_op_e                         mtb_op_o,
    input mtb_addr_t                       mtb_addr_o,
    input mtb_data_t                       mtb_wdata_o,
    input logic                            mtb_keep_o,
    input logic       [   NumWrappers-1:0] mtb_own_o,
    input logic       [   NumWrappers-1:0] ack_q,
    input logic                            tte_rd_gnt_o,
    input logic                            tte_wr_gnt_o,
    input logic                            tracker_push,
    input logic                            tracker_pop,
    input logic                            tracker_flush,
    input logic                            tracker_empty,
    input logic                            tracker_full,
    input mtb_addr_t                       head_addr,
    input logic                            head_descriptor,
    input logic                            march_rsp_o,
    input logic                            tte_rsp_o,
    input logic       [SegmentIdWidth-1:0] segment_o,
    input logic                            tte_start_o,
    input logic       [       IdWidth-1:0] current_q,
    input wrap_mode_e                      current_mode_q,
    input wrap_cfg_t  [   NumWrappers-1:0] active_q
);

  localparam int unsigned DrainHold = MtbDrainCycles + 1;

  // checking starts after the first reset edge; these flags need a start value
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  bit past_valid = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
    past_valid <= rst_ni && reset_seen;
  end

  logic [MaxWrappers-1:0] own_all;
  assign own_all = MaxWrappers'(mtb_own_o);

  // ownership: one wrapper requested at a time
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mtb_own_o));

  // one operation a cycle, and only to the wrapper that is requested
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tte_rd_gnt_o && tte_wr_gnt_o));

  a_op_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtb_valid_o |-> 32'(mtb_id_o) < NumWrappers && own_all[mtb_id_o]);

  // the mode of the grant is the latched mode of the current wrapper
  a_current_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(current_q) < NumWrappers |-> current_mode_q == active_q[current_q].mode);

  // request flops: the fields are zero without an operation
  a_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mtb_valid_o |-> {mtb_id_o, mtb_op_o, mtb_addr_o, mtb_wdata_o, mtb_keep_o} == '0);

  a_keep_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mtb_valid_o && mtb_keep_o |-> mtb_op_o == MtbRelease);

  a_owner_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && mtb_valid_o |-> $stable(
      mtb_own_o
  ));

  for (genvar number = 0; number < NumWrappers; number++) begin : g_wrapper
    // no request in the drain window after a fall of the request, nor with the acknowledge up
    a_drain_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $fell(
        mtb_own_o[number]
    ) |-> !mtb_own_o[number] [* DrainHold]);

    a_request_ack_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $rose(
        mtb_own_o[number]
    ) |-> !$past(
        ack_q[number]
    ));
  end

  // no request in the window after a block reset
  localparam int unsigned SinceWidth = $clog2(DrainHold + 1);
  logic [SinceWidth-1:0] since_reset_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != SinceWidth'(DrainHold)) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_reset_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q != SinceWidth'(DrainHold) |-> mtb_own_o == '0);

  // the transparent engine starts on the segment shown when the request rose, whatever the mode
  // does in between
  logic [   NumWrappers-1:0] own_prev_q;
  logic [SegmentIdWidth-1:0] request_segment_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      own_prev_q <= '0;
      request_segment_q <= '0;
    end else begin
      own_prev_q <= mtb_own_o;
      if ((mtb_own_o & ~own_prev_q) != '0) begin
        request_segment_q <= segment_o;
      end
    end
  end

  a_segment_of_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tte_start_o |-> segment_o == request_segment_q);

  // response tracker: no overflow, no pop of an empty tracker
  a_tracker_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracker_push && !tracker_flush |-> !tracker_full || tracker_pop);

  a_tracker_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracker_pop |-> !tracker_empty);

  a_response_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      march_rsp_o || tte_rsp_o |-> tracker_pop && !head_descriptor);

  // responses consumed in the order of the reads on the bus; a read is tracked from its cycle
  // on the bus, and an abort drops every read in flight
  mtb_addr_t read_order     [$];
  logic      read_descriptor[$];

  always @(posedge clk_i) begin
    if (!rst_ni || tracker_flush) begin
      read_order.delete();
      read_descriptor.delete();
    end else begin
      if (mtb_valid_o && (mtb_op_o == MtbRead || mtb_op_o == MtbDescriptor)) begin
        read_order.push_back(mtb_addr_o);
        read_descriptor.push_back(mtb_op_o == MtbDescriptor);
      end
      if (tracker_pop) begin
        a_order_nonempty : assert (read_order.size() > 0);
        if (read_order.size() > 0) begin
          a_order_addr : assert (head_addr == read_order[0]);
          a_order_kind : assert (head_descriptor == read_descriptor[0]);
          void'(read_order.pop_front());
          void'(read_descriptor.pop_front());
        end
      end
    end
  end

endmodule

bind pcs_wrap_test_bus pcs_wrap_test_checker #(
    .NumWrappers(NumWrappers)
) u_pcs_wrap_test_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mtb_valid_o    (mtb_valid_o),
    .mtb_id_o       (mtb_id_o),
    .mtb_op_o       (mtb_op_o),
    .mtb_addr_o     (mtb_addr_o),
    .mtb_wdata_o    (mtb_wdata_o),
    .mtb_keep_o     (mtb_keep_o),
    .mtb_own_o      (mtb_own_o),
    .ack_q          (ack_q),
    .tte_rd_gnt_o   (tte_rd_gnt_o),
    .tte_wr_gnt_o   (tte_wr_gnt_o),
    .tracker_push   (tracker_push),
    .tracker_pop    (tracker_pop),
    .tracker_flush  (tracker_flush),
    .tracker_empty  (tracker_empty),
    .tracker_full   (tracker_full),
    .head_addr      (head_addr),
    .head_descriptor(head_descriptor),
    .march_rsp_o    (march_rsp_o),
    .tte_rsp_o      (tte_rsp_o),
    .segment_o      (segment_o),
    .tte_start_o    (tte_start_o),
    .current_q      (current_q),
    .current_mode_q (current_mode_q),
    .active_q       (active_q)
);
