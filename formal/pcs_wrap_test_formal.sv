module pcs_wrap_test_formal
  import pcs_pkg::*;
#(
    localparam int unsigned NumWrappers = 3
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  init_done_i,
    input wrap_cfg_t [          MaxWrappers-1:0] cfg_wrap_i,
    input logic      [WrapGrantTimeoutWidth-1:0] cfg_grant_timeout_i,
    input logic      [          NumWrappers-1:0] mtb_ack_i,
    input logic      [          NumWrappers-1:0] mtb_rvalid_i,
    input mtb_data_t [          NumWrappers-1:0] mtb_rdata_i,
    input mtb_err_t  [          NumWrappers-1:0] mtb_err_i,
    input logic                                  march_rd_i,
    input logic                                  march_wr_i,
    input mtb_addr_t                             march_rd_addr_i,
    input mtb_addr_t                             march_wr_addr_i,
    input mtb_data_t                             march_wr_data_i,
    input logic                                  march_done_i,
    input logic                                  march_pass_i,
    input logic                                  tte_rd_req_i,
    input mtb_addr_t                             tte_rd_addr_i,
    input logic                                  tte_wr_req_i,
    input mtb_addr_t                             tte_wr_addr_i,
    input mtb_data_t                             tte_wr_data_i,
    input logic                                  tte_done_i,
    input logic                                  tte_pass_i,
    input logic                                  tte_keep_i
);

  localparam int unsigned DrainHold = MtbDrainCycles + 1;
  localparam int unsigned SinceWidth = $clog2(DrainHold + 1);

  logic                                                   mtb_valid;
  mtb_id_t                                                mtb_id;
  mtb_op_e                                                mtb_op;
  mtb_addr_t                                              mtb_addr;
  mtb_data_t                                              mtb_wdata;
  logic                                                   mtb_keep;
  logic          [   NumWrappers-1:0]                     mtb_own;
  mtb_id_t                                                current;
  logic                                                   skip_pause;
  mtb_geometry_t                                          geometry;
  logic          [SegmentIdWidth-1:0]                     segment;
  logic                                                   march_start;
  logic                                                   tte_start;
  logic                                                   abort;
  logic                                                   tte_rd_gnt;
  logic                                                   tte_wr_gnt;
  logic                                                   march_rsp;
  logic                                                   tte_rsp;
  mtb_data_t                                              rsp_data;
  logic                                                   rsp_check_fail;
  wrap_cfg_t     [   NumWrappers-1:0]                     active;
  logic          [   NumWrappers-1:0][               2:0] state;
  logic          [   NumWrappers-1:0][SegmentIdWidth-1:0] next_segment;
  logic          [   NumWrappers-1:0]                     protocol;
  check_t        [   NumWrappers-1:0]                     reason;
  logic          [   NumWrappers-1:0]                     read_error;
  logic                                                   grant_timeout;
  logic                                                   test_done;
  logic                                                   test_pass;
  logic                                                   sweep_done;
  logic                                                   release_issue;
  logic                                                   release_keep;
  logic          [   NumWrappers-1:0]                     mode_change;
  logic                                                   busy;
  logic                                                   owned;

  pcs_wrap_test_bus #(
      .NumWrappers  (NumWrappers),
      .WrapWordsLog2({4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd12, 4'd8, 4'd10}),
      .WrapWidth    ({7'd8, 7'd8, 7'd8, 7'd8, 7'd48, 7'd16, 7'd32, 7'd64}),
      .WrapRowLog2  ({4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd6, 4'd4, 4'd5})
  ) u_bus (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .cfg_wrap_i         (cfg_wrap_i),
      .cfg_grant_timeout_i(cfg_grant_timeout_i),
      .mtb_valid_o        (mtb_valid),
      .mtb_id_o           (mtb_id),
      .mtb_op_o           (mtb_op),
      .mtb_addr_o         (mtb_addr),
      .mtb_wdata_o        (mtb_wdata),
      .mtb_keep_o         (mtb_keep),
      .mtb_own_o          (mtb_own),
      .mtb_ack_i          (mtb_ack_i),
      .mtb_rvalid_i       (mtb_rvalid_i),
      .mtb_rdata_i        (mtb_rdata_i),
      .mtb_err_i          (mtb_err_i),
      .current_o          (current),
      .skip_pause_o       (skip_pause),
      .geometry_o         (geometry),
      .segment_o          (segment),
      .march_start_o      (march_start),
      .tte_start_o        (tte_start),
      .abort_o            (abort),
      .march_rd_i         (march_rd_i),
      .march_wr_i         (march_wr_i),
      .march_rd_addr_i    (march_rd_addr_i),
      .march_wr_addr_i    (march_wr_addr_i),
      .march_wr_data_i    (march_wr_data_i),
      .march_done_i       (march_done_i),
      .march_pass_i       (march_pass_i),
      .tte_rd_req_i       (tte_rd_req_i),
      .tte_rd_addr_i      (tte_rd_addr_i),
      .tte_wr_req_i       (tte_wr_req_i),
      .tte_wr_addr_i      (tte_wr_addr_i),
      .tte_wr_data_i      (tte_wr_data_i),
      .tte_rd_gnt_o       (tte_rd_gnt),
      .tte_wr_gnt_o       (tte_wr_gnt),
      .tte_done_i         (tte_done_i),
      .tte_pass_i         (tte_pass_i),
      .tte_keep_i         (tte_keep_i),
      .march_rsp_o        (march_rsp),
      .tte_rsp_o          (tte_rsp),
      .rsp_data_o         (rsp_data),
      .rsp_check_fail_o   (rsp_check_fail),
      .active_o           (active),
      .state_o            (state),
      .next_segment_o     (next_segment),
      .protocol_o         (protocol),
      .reason_o           (reason),
      .read_error_o       (read_error),
      .grant_timeout_o    (grant_timeout),
      .test_done_o        (test_done),
      .test_pass_o        (test_pass),
      .sweep_done_o       (sweep_done),
      .release_o          (release_issue),
      .release_keep_o     (release_keep),
      .mode_change_o      (mode_change),
      .busy_o             (busy),
      .owned_o            (owned)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // cycles since each fall of a request or since reset, counted to the window's length
  logic [NumWrappers-1:0][SinceWidth-1:0] since_q;
  logic [NumWrappers-1:0]                 own_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      if (!rst_ni || (own_q[number] && !mtb_own[number])) begin
        since_q[number] <= '0;
      end else if (since_q[number] != SinceWidth'(DrainHold)) begin
        since_q[number] <= since_q[number] + 1'b1;
      end
    end
    own_q <= rst_ni ? mtb_own : '0;
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // one wrapper requested at a time
      assert ((mtb_own & (mtb_own - 1'b1)) == '0);
      // operations only to the wrapper that is requested
      assert (!mtb_valid || (32'(mtb_id) < NumWrappers && mtb_own[mtb_id[1:0]]));
      // no request in the drain window after a fall or after reset
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        assert (!mtb_own[number] || own_q[number] || since_q[number] == SinceWidth'(DrainHold));
      end
    end
  end

  // reachability, for the cover run
  always_comb begin
    if (rst_ni && started_q) begin
      cover (mtb_own[2]);
      cover (mtb_valid && mtb_op == MtbDescriptor);
      cover (grant_timeout);
      cover (protocol[1] && reason[1] == WrapErrDescriptor);
      cover (mtb_valid && mtb_op == MtbRelease && mtb_keep);
      cover (own_q[0] && !mtb_own[0] && state[0] == 3'd4);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{
    mtb_op,
    mtb_addr,
    mtb_wdata,
    mtb_keep,
    current,
    skip_pause,
    geometry,
    segment,
    march_start,
    tte_start,
    abort,
    tte_rd_gnt,
    tte_wr_gnt,
    march_rsp,
    tte_rsp,
    rsp_data,
    rsp_check_fail,
    active,
    next_segment,
    read_error,
    test_done,
    test_pass,
    sweep_done,
    release_issue,
    release_keep,
    mode_change,
    busy,
    owned
  };

endmodule
