module pcs_wrap_test
  import pcs_pkg::*;
#(
    parameter int unsigned NumWrappers = 4,
    // geometry of wrapper n at bits n * field width, wrapper 0 lowest
    parameter logic [MaxWrappers*WrapLog2Width-1:0] WrapWordsLog2 = {
      4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd12, 4'd8, 4'd10
    },
    parameter logic [MaxWrappers*WrapWidthWidth-1:0] WrapWidth = {
      7'd8, 7'd8, 7'd8, 7'd8, 7'd48, 7'd16, 7'd32, 7'd64
    },
    parameter logic [MaxWrappers*WrapLog2Width-1:0] WrapRowLog2 = {
      4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd6, 4'd4, 4'd5
    },
    localparam int unsigned Ports = (NumWrappers > 0) ? NumWrappers : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    pcs_cfg_if.wrap_test cfg,
    pcs_cfg_if.engine program_cfg,
    pcs_wrap_if.ctrl wrap,
    pcs_err_if.source march_err,
    pcs_err_if.source tte_err,
    pcs_err_if.source err,

    // memory test bus
    output logic                  mtb_valid_o,
    output mtb_id_t               mtb_id_o,
    output mtb_op_e               mtb_op_o,
    output mtb_addr_t             mtb_addr_o,
    output mtb_data_t             mtb_wdata_o,
    output logic                  mtb_keep_o,
    output logic      [Ports-1:0] mtb_own_o,
    input  logic      [Ports-1:0] mtb_ack_i,
    input  logic      [Ports-1:0] mtb_rvalid_i,
    input  mtb_data_t [Ports-1:0] mtb_rdata_i,
    input  mtb_err_t  [Ports-1:0] mtb_err_i
);

  if (NumWrappers > 0) begin : g_bus
    pcs_test_if #(.AddrWidth(MtbAddrWidth)) march_test ();
    pcs_bank_if #(
        .AddrWidth(MtbAddrWidth),
        .DataWidth(MtbDataWidth)
    ) march_bank ();
    pcs_ref_if #(
        .AddrWidth(MtbAddrWidth),
        .DataWidth(MtbDataWidth)
    ) tte_ref ();
    pcs_seg_if tte_seg ();

    mtb_id_t                                                current;
    logic                                                   skip_pause;
    mem_id_t                                                mem;
    mtb_geometry_t                                          geometry;
    logic          [SegmentIdWidth-1:0]                     segment;
    logic                                                   march_start;
    logic                                                   tte_start;
    logic                                                   abort;
    logic                                                   tte_done;
    logic                                                   tte_pass;
    logic                                                   tte_keep;
    logic          [              31:0]                     tte_status;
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
    logic                                                   busy;
    logic                                                   owned;
    logic          [   NumWrappers-1:0]                     mode_change;
    logic                                                   fail;
    mtb_addr_t                                              fail_word;

    assign mem = MemIdWrapperBase + mem_id_t'(current);

    // scheduler and bus master
    pcs_wrap_test_bus #(
        .NumWrappers  (NumWrappers),
        .WrapWordsLog2(WrapWordsLog2),
        .WrapWidth    (WrapWidth),
        .WrapRowLog2  (WrapRowLog2)
    ) u_bus (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .init_done_i        (init_done_i),
        .cfg_wrap_i         (cfg.wrap),
        .cfg_grant_timeout_i(cfg.wrap_grant_timeout),
        .mtb_valid_o        (mtb_valid_o),
        .mtb_id_o           (mtb_id_o),
        .mtb_op_o           (mtb_op_o),
        .mtb_addr_o         (mtb_addr_o),
        .mtb_wdata_o        (mtb_wdata_o),
        .mtb_keep_o         (mtb_keep_o),
        .mtb_own_o          (mtb_own_o),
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
        .march_rd_i         (march_bank.rd_en),
        .march_wr_i         (march_bank.wr_en),
        .march_rd_addr_i    (march_bank.rd_addr),
        .march_wr_addr_i    (march_bank.wr_addr),
        .march_wr_data_i    (march_bank.wr_data),
        .march_done_i       (march_test.done),
        .march_pass_i       (march_test.pass),
        .tte_rd_req_i       (tte_ref.rd_req),
        .tte_rd_addr_i      (tte_ref.rd_addr),
        .tte_wr_req_i       (tte_ref.wr_req),
        .tte_wr_addr_i      (tte_ref.wr_addr),
        .tte_wr_data_i      (tte_ref.wr_word),
        .tte_rd_gnt_o       (tte_ref.rd_gnt),
        .tte_wr_gnt_o       (tte_ref.wr_gnt),
        .tte_done_i         (tte_done),
        .tte_pass_i         (tte_pass),
        .tte_keep_i         (tte_keep),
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

    // march engine of the wrappers
    assign march_test.start = march_start;
    assign march_test.bank = '0;
    assign march_test.boot = 1'b0;
    assign march_test.spare_rows = 1'b0;
    assign march_test.skip_rows = '0;
    assign march_test.wake = 1'b0;
    assign march_bank.rd_valid = march_rsp;
    assign march_bank.rd_data = rsp_data;

    pcs_march #(
        .WrapperPort(1'b1),
        .AddrWidth  (MtbAddrWidth),
        .DataWidth  (MtbDataWidth)
    ) u_march (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg         (program_cfg),
        .test        (march_test),
        .bank        (march_bank),
        .err         (march_err),
        .geometry_i  (geometry),
        .skip_pause_i(skip_pause),
        .mem_i       (mem),
        .abort_i     (abort)
    );

    // transparent engine of the wrappers; every request is granted at once while a segment
    // runs, and the check bit of each response gives its word state
    assign tte_ref.rsp_valid = tte_rsp;
    assign tte_ref.rsp_word = rsp_data;
    assign tte_ref.rsp_data = '0;
    assign tte_ref.rsp_state = rsp_check_fail ? WsUncorrectable : WsClean;
    assign tte_ref.rsp_syndrome = '0;
    assign tte_ref.wr_drop = 1'b0;
    assign tte_seg.restore_done = 1'b0;

    pcs_tte #(
        .WrapperPort(1'b1),
        .AddrWidth  (MtbAddrWidth),
        .DataWidth  (MtbDataWidth)
    ) u_tte (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_done_i (init_done_i),
        .cfg         (program_cfg),
        .ref_port    (tte_ref),
        .seg         (tte_seg),
        .err         (tte_err),
        .status_o    (tte_status),
        .start_i     (tte_start),
        .segment_i   (segment),
        .geometry_i  (geometry),
        .skip_pause_i(skip_pause),
        .mem_i       (mem),
        .abort_i     (abort),
        .done_o      (tte_done),
        .pass_o      (tte_pass),
        .keep_o      (tte_keep)
    );

    // failing words as the engines report them
    assign fail = march_err.valid || tte_err.valid;
    assign fail_word = march_err.valid ? mtb_addr_t'(march_err.addr) : mtb_addr_t'(tte_err.addr);

    // status words and the controller's own reports
    logic [NumWrappers-1:0][31:0] status_word;
    logic [NumWrappers-1:0][31:0] done_word;
    logic [NumWrappers-1:0][31:0] fails_word;
    logic [NumWrappers-1:0][31:0] last_fail_word;
    logic [NumWrappers-1:0][31:0] errors_word;
    logic [NumWrappers-1:0][31:0] active_word;

    pcs_wrap_test_status #(
        .NumWrappers(NumWrappers)
    ) u_status (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .current_i      (current),
        .cfg_wrap_i     (cfg.wrap[NumWrappers-1:0]),
        .mode_change_i  (mode_change),
        .active_i       (active),
        .state_i        (state),
        .next_segment_i (next_segment),
        .protocol_i     (protocol),
        .reason_i       (reason),
        .read_error_i   (read_error),
        .grant_timeout_i(grant_timeout),
        .test_done_i    (test_done),
        .test_pass_i    (test_pass),
        .sweep_done_i   (sweep_done),
        .release_i      (release_issue),
        .release_keep_i (release_keep),
        .fail_i         (fail),
        .fail_word_i    (fail_word),
        .status_o       (status_word),
        .done_o         (done_word),
        .fails_o        (fails_word),
        .last_fail_o    (last_fail_word),
        .errors_o       (errors_word),
        .active_o       (active_word),
        .err_valid_o    (err.valid),
        .err_class_o    (err.err_class),
        .err_mem_o      (err.mem),
        .err_syndrome_o (err.syndrome)
    );

    assign err.addr = '0;

    always_comb begin
      wrap.status = '0;
      wrap.done = '0;
      wrap.fails = '0;
      wrap.last_fail = '0;
      wrap.errors = '0;
      wrap.active = '0;
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        wrap.status[number] = status_word[number];
        wrap.done[number] = done_word[number];
        wrap.fails[number] = fails_word[number];
        wrap.last_fail[number] = last_fail_word[number];
        wrap.errors[number] = errors_word[number];
        wrap.active[number] = active_word[number];
      end
    end

    assign wrap.busy = busy;
    assign wrap.owned = owned;
    assign wrap.owned_id = current;

    logic unused_engines;
    assign unused_engines = ^{
      march_test.busy,
      march_test.fail_count,
      march_test.fail_overflow,
      march_test.fail_word,
      march_test.fail_rows,
      march_bank.rd_bank,
      march_bank.wr_bank,
      tte_ref.wr_cond,
      tte_seg.lock,
      tte_seg.segment,
      tte_seg.copy,
      tte_seg.restore,
      tte_status,
      march_err.err_class,
      march_err.mem,
      march_err.syndrome,
      tte_err.err_class,
      tte_err.mem,
      tte_err.syndrome
    };
  end else begin : g_none
    assign mtb_valid_o = 1'b0;
    assign mtb_id_o = '0;
    assign mtb_op_o = MtbRead;
    assign mtb_addr_o = '0;
    assign mtb_wdata_o = '0;
    assign mtb_keep_o = 1'b0;
    assign mtb_own_o = '0;

    assign march_err.valid = 1'b0;
    assign march_err.err_class = ErrMarchFail;
    assign march_err.mem = '0;
    assign march_err.addr = '0;
    assign march_err.syndrome = '0;
    assign tte_err.valid = 1'b0;
    assign tte_err.err_class = ErrSignature;
    assign tte_err.mem = '0;
    assign tte_err.addr = '0;
    assign tte_err.syndrome = '0;
    assign err.valid = 1'b0;
    assign err.err_class = ErrWrapProtocol;
    assign err.mem = '0;
    assign err.addr = '0;
    assign err.syndrome = '0;

    assign wrap.status = '0;
    assign wrap.done = '0;
    assign wrap.fails = '0;
    assign wrap.last_fail = '0;
    assign wrap.errors = '0;
    assign wrap.active = '0;
    assign wrap.busy = 1'b0;
    assign wrap.owned = 1'b0;
    assign wrap.owned_id = '0;

    logic unused_inputs;
    assign unused_inputs = ^{
      clk_i,
      rst_ni,
      init_done_i,
      cfg.wrap,
      cfg.wrap_grant_timeout,
      mtb_ack_i,
      mtb_rvalid_i,
      mtb_rdata_i,
      mtb_err_i
    };
  end

endmodule
