module pcs_wrap_test_bus
  import pcs_pkg::*;
#(
    parameter int unsigned NumWrappers = 4,
    parameter logic [MaxWrappers*WrapLog2Width-1:0] WrapWordsLog2 = '0,
    parameter logic [MaxWrappers*WrapWidthWidth-1:0] WrapWidth = '0,
    parameter logic [MaxWrappers*WrapLog2Width-1:0] WrapRowLog2 = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // configuration in force
    input wrap_cfg_t [MaxWrappers-1:0] cfg_wrap_i,
    input logic [WrapGrantTimeoutWidth-1:0] cfg_grant_timeout_i,

    // memory test bus
    output logic mtb_valid_o,
    output mtb_id_t mtb_id_o,
    output mtb_op_e mtb_op_o,
    output mtb_addr_t mtb_addr_o,
    output mtb_data_t mtb_wdata_o,
    output logic mtb_keep_o,
    output logic [NumWrappers-1:0] mtb_own_o,
    input logic [NumWrappers-1:0] mtb_ack_i,
    input logic [NumWrappers-1:0] mtb_rvalid_i,
    input mtb_data_t [NumWrappers-1:0] mtb_rdata_i,
    input mtb_err_t [NumWrappers-1:0] mtb_err_i,

    // engines of the wrapper under test
    output mtb_id_t current_o,
    output logic skip_pause_o,
    output mtb_geometry_t geometry_o,
    output logic [SegmentIdWidth-1:0] segment_o,
    output logic march_start_o,
    output logic tte_start_o,
    output logic abort_o,
    input logic march_rd_i,
    input logic march_wr_i,
    input mtb_addr_t march_rd_addr_i,
    input mtb_addr_t march_wr_addr_i,
    input mtb_data_t march_wr_data_i,
    input logic march_done_i,
    input logic march_pass_i,
    input logic tte_rd_req_i,
    input mtb_addr_t tte_rd_addr_i,
    input logic tte_wr_req_i,
    input mtb_addr_t tte_wr_addr_i,
    input mtb_data_t tte_wr_data_i,
    output logic tte_rd_gnt_o,
    output logic tte_wr_gnt_o,
    input logic tte_done_i,
    input logic tte_pass_i,
    input logic tte_keep_i,
    output logic march_rsp_o,
    output logic tte_rsp_o,
    output mtb_data_t rsp_data_o,
    output logic rsp_check_fail_o,

    // events for the status and the reports
    output wrap_cfg_t [NumWrappers-1:0] active_o,
    output logic [NumWrappers-1:0][2:0] state_o,
    output logic [NumWrappers-1:0][SegmentIdWidth-1:0] next_segment_o,
    output logic [NumWrappers-1:0] protocol_o,
    output check_t [NumWrappers-1:0] reason_o,
    output logic [NumWrappers-1:0] read_error_o,
    output logic grant_timeout_o,
    output logic test_done_o,
    output logic test_pass_o,
    output logic sweep_done_o,
    output logic release_o,
    output logic release_keep_o,
    output logic [NumWrappers-1:0] mode_change_o,
    output logic busy_o,
    output logic owned_o
);

  localparam int unsigned IdWidth = (NumWrappers > 1) ? $clog2(NumWrappers) : 1;
  localparam int unsigned Slots = 1 << IdWidth;
  localparam int unsigned DrainWidth = $clog2(MtbDrainCycles + 2);
  localparam int unsigned AckFallWidth = $clog2(MtbAckFallLimit + 1);
  localparam int unsigned SegmentCountWidth = MtbAddrWidth - SegmentAddrWidth + 1;

  // a read may wait 32 cycles for its answer while one more is issued in every cycle
  localparam int unsigned TrackerDepth = 2 * MtbResponseLimit;

  // the drain window covers the 32 cycles of the inputs after the fall, one more in the
  // registered copies
  localparam logic [DrainWidth-1:0] DrainStart = DrainWidth'(MtbDrainCycles + 1);

  // wrapper status states
  localparam logic [2:0] StatusIdle = 3'd0;
  localparam logic [2:0] StatusRequesting = 3'd1;
  localparam logic [2:0] StatusOwned = 3'd2;
  localparam logic [2:0] StatusReleasing = 3'd3;
  localparam logic [2:0] StatusDrain = 3'd4;

  typedef enum logic [2:0] {
    SchIdle,
    SchRequest,
    SchDescriptor,
    SchDescWait,
    SchTest,
    SchFinish,
    SchAbort,
    SchRelease
  } sched_e;


  function automatic logic mode_on(wrap_mode_e mode);
    return mode == WrapMarch || mode == WrapTransparent;
  endfunction

  // geometry of each wrapper, from the parameters
  mtb_geometry_t [NumWrappers-1:0] geometry_table;

  for (genvar number = 0; number < NumWrappers; number++) begin : g_geometry
    assign geometry_table[number] = '{
            words_log2: WrapWordsLog2[WrapLog2Width*number+:WrapLog2Width],
            width: WrapWidth[WrapWidthWidth*number+:WrapWidthWidth],
            row_log2: WrapRowLog2[WrapLog2Width*number+:WrapLog2Width]
        };
  end

  // registered inputs
  logic      [NumWrappers-1:0] ack_q;
  logic      [NumWrappers-1:0] rvalid_q;
  mtb_data_t [NumWrappers-1:0] rdata_q;
  mtb_err_t  [NumWrappers-1:0] err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q    <= '0;
      rvalid_q <= '0;
      err_q    <= '0;
    end else begin
      ack_q    <= mtb_ack_i;
      rvalid_q <= mtb_rvalid_i;
      err_q    <= mtb_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rdata_q <= mtb_rdata_i;
  end

  // scheduler state
  sched_e                                                        state_q;
  logic          [              IdWidth-1:0]                     pointer_q;
  logic          [              IdWidth-1:0]                     current_q;
  wrap_mode_e                                                    current_mode_q;
  logic          [          NumWrappers-1:0]                     own_q;
  logic          [          NumWrappers-1:0][    DrainWidth-1:0] drain_q;
  wrap_cfg_t     [          NumWrappers-1:0]                     active_q;
  logic          [          NumWrappers-1:0][SegmentIdWidth-1:0] segment_q;
  logic          [WrapGrantTimeoutWidth-1:0]                     grant_count_q;
  logic          [         AckFallWidth-1:0]                     release_count_q;
  logic                                                          aborted_q;
  logic                                                          reported_q;
  logic                                                          pass_q;
  wrap_mode_e    [          NumWrappers-1:0]                     mode_q;
  logic                                                          keep_q;
  logic                                                          start_q;
  logic                                                          abort_q;
  mtb_geometry_t                                                 geometry_q;
  logic          [    SegmentCountWidth-1:0]                     segments_q;

  // bus request flops
  logic                                                          valid_q;
  mtb_id_t                                                       id_q;
  mtb_op_e                                                       op_q;
  mtb_addr_t                                                     addr_q;
  mtb_data_t                                                     wdata_q;
  logic                                                          keep_out_q;

  // current wrapper
  logic                                                          current_ack;
  logic                                                          current_rvalid;
  mtb_data_t                                                     current_rdata;
  logic                                                          current_owned_access;
  logic          [              IdWidth-1:0]                     pointer_next;
  logic          [              IdWidth-1:0]                     current_next;
  logic                                                          candidate;
  logic          [WrapGrantTimeoutWidth-1:0]                     grant_limit;

  // views padded to a power of two, so that a wrapper index never selects past the end
  logic          [                Slots-1:0]                     ack_slot;
  logic          [                Slots-1:0]                     rvalid_slot;
  mtb_data_t     [                Slots-1:0]                     rdata_slot;
  mtb_err_t      [                Slots-1:0]                     err_slot;
  logic          [                Slots-1:0][    DrainWidth-1:0] drain_slot;
  wrap_cfg_t     [                Slots-1:0]                     active_slot;
  logic          [                Slots-1:0][SegmentIdWidth-1:0] segment_slot;
  mtb_geometry_t [                Slots-1:0]                     geometry_slot;

  always_comb begin
    ack_slot = '0;
    rvalid_slot = '0;
    rdata_slot = '0;
    err_slot = '0;
    drain_slot = '0;
    active_slot = '0;
    segment_slot = '0;
    geometry_slot = '0;
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      ack_slot[number] = ack_q[number];
      rvalid_slot[number] = rvalid_q[number];
      rdata_slot[number] = rdata_q[number];
      err_slot[number] = err_q[number];
      drain_slot[number] = drain_q[number];
      active_slot[number] = active_q[number];
      segment_slot[number] = segment_q[number];
      geometry_slot[number] = geometry_table[number];
    end
  end

  assign current_ack = ack_slot[current_q];
  assign current_rvalid = rvalid_slot[current_q];
  assign current_rdata = rdata_slot[current_q];
  assign current_owned_access = err_slot[current_q][MtbErrOwnedAccess];
  assign pointer_next = (pointer_q == IdWidth'(NumWrappers - 1)) ? '0 : pointer_q + 1'b1;
  assign current_next = (current_q == IdWidth'(NumWrappers - 1)) ? '0 : current_q + 1'b1;
  assign candidate = init_done_i && mode_on(
      cfg_wrap_i[pointer_q].mode
  ) && drain_slot[pointer_q] == '0 && !ack_slot[pointer_q];
  assign grant_limit = (cfg_grant_timeout_i == '0) ? WrapGrantTimeoutReset : cfg_grant_timeout_i;

  // response tracker
  logic                                   tracker_push;
  logic                                   tracker_push_descriptor;
  mtb_addr_t                              tracker_push_addr;
  logic                                   tracker_pop;
  logic                                   tracker_flush;
  logic                                   tracker_empty;
  logic                                   tracker_full;
  logic                                   head_descriptor;
  mtb_addr_t                              head_addr;
  logic                                   head_late;
  logic      [$clog2(TrackerDepth+1)-1:0] tracker_count;

  pcs_wrap_test_tracker #(
      .Depth(TrackerDepth)
  ) u_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (tracker_flush),
      .push_i           (tracker_push),
      .push_descriptor_i(tracker_push_descriptor),
      .push_addr_i      (tracker_push_addr),
      .pop_i            (tracker_pop),
      .empty_o          (tracker_empty),
      .full_o           (tracker_full),
      .head_descriptor_o(head_descriptor),
      .head_addr_o      (head_addr),
      .head_late_o      (head_late),
      .count_o          (tracker_count)
  );

  // grant phases: granted until the release is sent, then releasing
  logic granted;
  logic releasing;
  logic test_phase;
  logic testing;

  assign granted = state_q inside {SchDescriptor, SchDescWait, SchTest, SchFinish};
  assign releasing = state_q == SchAbort || state_q == SchRelease;
  assign test_phase = granted || releasing;
  assign testing = state_q == SchTest;

  // answers of the current wrapper are taken in order while granted; after an abort or the
  // release they belong to a test that has ended and are discarded
  logic      consume;
  logic      descriptor_match;
  mtb_data_t descriptor_expected;

  assign consume = granted && !aborted_q && current_rvalid && !tracker_empty;
  assign tracker_pop = consume;
  assign descriptor_expected = wrap_descriptor(
      geometry_q.words_log2, geometry_q.width, geometry_q.row_log2, mtb_id_t'(current_q)
  );
  assign descriptor_match = current_rdata == descriptor_expected;

  // answers and error reports of every wrapper
  logic [NumWrappers-1:0] engaged;
  logic [NumWrappers-1:0] discard;
  logic [NumWrappers-1:0] stray;
  logic [NumWrappers-1:0] owned_access;
  logic [NumWrappers-1:0] protocol;
  check_t [NumWrappers-1:0] reason;

  // protocol errors of the grant in progress; only the first of reasons 1 to 5 is reported
  logic ack_early;
  logic response_late;
  logic descriptor_bad;
  logic ack_late;
  logic grant_error;
  logic current_stray;
  logic abort_now;
  check_t grant_reason;

  assign ack_early = granted && !aborted_q && !current_ack;
  assign response_late = granted && !aborted_q && head_late && !consume;
  assign descriptor_bad = state_q == SchDescWait && consume && head_descriptor && !descriptor_match;
  assign ack_late = state_q == SchRelease && current_ack &&
      release_count_q == AckFallWidth'(MtbAckFallLimit);
  assign grant_error = !reported_q &&
      (ack_early || response_late || descriptor_bad || current_stray || ack_late);
  assign abort_now = granted && !aborted_q && (grant_error || current_owned_access);

  always_comb begin
    if (ack_early) begin
      grant_reason = WrapErrAckEarly;
    end else if (response_late) begin
      grant_reason = WrapErrTimeout;
    end else if (descriptor_bad) begin
      grant_reason = WrapErrDescriptor;
    end else if (ack_late) begin
      grant_reason = WrapErrAckLate;
    end else begin
      grant_reason = WrapErrStray;
    end
  end

  always_comb begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      engaged[number] = test_phase && current_q == IdWidth'(number);
      discard[number] = drain_q[number] != '0 || (engaged[number] && (aborted_q || releasing));
      stray[number] = rvalid_q[number] && !discard[number] && !(engaged[number] && !tracker_empty);
      owned_access[number] = err_q[number][MtbErrOwnedAccess];
      protocol[number] = owned_access[number];
      reason[number] = WrapErrOwnedAccess;
      if (engaged[number]) begin
        if (grant_error) begin
          protocol[number] = 1'b1;
          reason[number]   = grant_reason;
        end
      end else if (stray[number]) begin
        protocol[number] = 1'b1;
        reason[number]   = WrapErrStray;
      end
      read_error_o[number] = err_q[number][MtbErrReadCheck];
    end
  end

  assign current_stray = |(stray & engaged);
  assign protocol_o = protocol;
  assign reason_o = reason;

  // engine operations, one a cycle; transparent requests are granted while the segment runs,
  // and an operation of the cycle of an abort is dropped
  logic      tte_mode;
  logic      engine_read;
  logic      engine_write;
  mtb_addr_t engine_addr;
  mtb_data_t engine_data;

  assign tte_mode = current_mode_q == WrapTransparent;
  assign tte_rd_gnt_o = testing && tte_mode && tte_rd_req_i;
  assign tte_wr_gnt_o = testing && tte_mode && tte_wr_req_i && !tte_rd_req_i;

  always_comb begin
    if (tte_mode) begin
      engine_read  = tte_rd_gnt_o;
      engine_write = tte_wr_gnt_o;
      engine_addr  = tte_rd_gnt_o ? tte_rd_addr_i : tte_wr_addr_i;
      engine_data  = tte_wr_data_i;
    end else begin
      engine_read  = testing && march_rd_i;
      engine_write = testing && march_wr_i && !march_rd_i;
      engine_addr  = march_rd_i ? march_rd_addr_i : march_wr_addr_i;
      engine_data  = march_wr_data_i;
    end
  end

  // bus issue
  logic      issue;
  mtb_op_e   issue_op;
  mtb_addr_t issue_addr;
  mtb_data_t issue_data;
  logic      issue_keep;

  always_comb begin
    issue = 1'b0;
    issue_op = MtbRead;
    issue_addr = '0;
    issue_data = '0;
    issue_keep = 1'b0;
    case (state_q)
      SchDescriptor: begin
        issue = !abort_now;
        issue_op = MtbDescriptor;
      end
      SchTest: begin
        issue = (engine_read || engine_write) && !abort_now;
        issue_op = engine_read ? MtbRead : MtbWrite;
        issue_addr = engine_addr;
        issue_data = engine_write ? engine_data : '0;
      end
      SchFinish: begin
        issue = tracker_empty && !abort_now;
        issue_op = MtbRelease;
        issue_keep = keep_q;
      end
      SchAbort: begin
        issue = 1'b1;
        issue_op = MtbRelease;
      end
      default: ;
    endcase
  end

  assign tracker_push = issue && (issue_op == MtbRead || issue_op == MtbDescriptor);
  assign tracker_push_descriptor = issue_op == MtbDescriptor;
  assign tracker_push_addr = issue_addr;
  assign tracker_flush = abort_now || !granted;

  // request flops, zero without an operation
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      id_q <= '0;
      op_q <= MtbRead;
      addr_q <= '0;
      wdata_q <= '0;
      keep_out_q <= 1'b0;
    end else begin
      valid_q <= issue;
      id_q <= issue ? mtb_id_t'(current_q) : '0;
      op_q <= issue ? issue_op : MtbRead;
      addr_q <= issue ? issue_addr : '0;
      wdata_q <= issue ? issue_data : '0;
      keep_out_q <= issue && issue_keep;
    end
  end

  assign mtb_valid_o = valid_q;
  assign mtb_id_o = id_q;
  assign mtb_op_o = op_q;
  assign mtb_addr_o = addr_q;
  assign mtb_wdata_o = wdata_q;
  assign mtb_keep_o = keep_out_q;
  assign mtb_own_o = own_q;

  // end of a grant: the request falls, the drain window starts and the turn passes on
  logic request_fall;
  logic engine_done;
  logic engine_pass;
  logic segment_last;
  logic complete;

  assign request_fall = (state_q == SchRequest && !current_ack && grant_count_q == '0) ||
      (state_q == SchRelease && (!current_ack || release_count_q == AckFallWidth'(MtbAckFallLimit)));
  assign engine_done = tte_mode ? tte_done_i : march_done_i;
  assign engine_pass = tte_mode ? tte_pass_i : march_pass_i;
  assign segment_last = segment_slot[current_q] == SegmentIdWidth'(segments_q - 1'b1);
  assign complete = state_q == SchFinish && tracker_empty && !abort_now;

  // scheduler
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SchIdle;
      pointer_q <= '0;
      current_q <= '0;
      current_mode_q <= WrapOff;
      own_q <= '0;
      grant_count_q <= '0;
      release_count_q <= '0;
      aborted_q <= 1'b0;
      reported_q <= 1'b0;
      keep_q <= 1'b0;
      pass_q <= 1'b0;
      start_q <= 1'b0;
      abort_q <= 1'b0;
      geometry_q <= '0;
      segments_q <= '0;
    end else begin
      start_q <= 1'b0;
      abort_q <= abort_now;
      if (abort_now) begin
        aborted_q <= 1'b1;
      end
      if (test_phase && grant_error) begin
        reported_q <= 1'b1;
      end
      case (state_q)
        SchIdle: begin
          if (candidate) begin
            state_q <= SchRequest;
            current_q <= pointer_q;
            current_mode_q <= cfg_wrap_i[pointer_q].mode;
            grant_count_q <= grant_limit;
            aborted_q <= 1'b0;
            reported_q <= 1'b0;
            keep_q <= 1'b0;
            geometry_q <= geometry_slot[pointer_q];
            segments_q <= SegmentCountWidth'(1) <<
                (geometry_slot[pointer_q].words_log2 - WrapLog2Width'(SegmentAddrWidth));
          end else begin
            pointer_q <= pointer_next;
          end
        end
        SchRequest: begin
          if (current_ack) begin
            state_q <= SchDescriptor;
          end else if (grant_count_q == '0) begin
            state_q <= SchIdle;
          end else begin
            grant_count_q <= grant_count_q - 1'b1;
          end
        end
        SchDescriptor: begin
          if (abort_now) begin
            state_q <= SchAbort;
          end else begin
            state_q <= SchDescWait;
          end
        end
        SchDescWait: begin
          if (abort_now) begin
            state_q <= SchAbort;
          end else if (consume) begin
            state_q <= SchTest;
            start_q <= 1'b1;
          end
        end
        SchTest: begin
          if (abort_now) begin
            state_q <= SchAbort;
          end else if (engine_done) begin
            state_q <= SchFinish;
            keep_q  <= tte_mode && tte_keep_i;
            pass_q  <= engine_pass;
          end
        end
        SchFinish: begin
          if (abort_now) begin
            state_q <= SchAbort;
          end else if (tracker_empty) begin
            state_q <= SchRelease;
            release_count_q <= '0;
          end
        end
        SchAbort: begin
          state_q <= SchRelease;
          release_count_q <= '0;
        end
        SchRelease: begin
          if (request_fall) begin
            state_q <= SchIdle;
          end else begin
            release_count_q <= release_count_q + 1'b1;
          end
        end
        default: state_q <= SchIdle;
      endcase
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (state_q == SchIdle && candidate && pointer_q == IdWidth'(number)) begin
          own_q[number] <= 1'b1;
        end
        if (request_fall && current_q == IdWidth'(number)) begin
          own_q[number] <= 1'b0;
        end
      end
      if (request_fall) begin
        pointer_q <= current_next;
      end
    end
  end

  // drain windows, also after a block reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q <= {NumWrappers{DrainStart}};
    end else begin
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (request_fall && current_q == IdWidth'(number)) begin
          drain_q[number] <= DrainStart;
        end else if (drain_q[number] != '0) begin
          drain_q[number] <= drain_q[number] - 1'b1;
        end
      end
    end
  end

  // configuration latched at the start of each request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (state_q == SchIdle && candidate && pointer_q == IdWidth'(number)) begin
          active_q[number] <= cfg_wrap_i[number];
        end
      end
    end
  end

  // changes of the mode in force; one that meets a request or grant of the wrapper resets its
  // segment number when that grant ends, so that the grant runs on the segment it was started on
  logic [NumWrappers-1:0] mode_change;
  logic [NumWrappers-1:0] in_grant;
  logic [NumWrappers-1:0] grant_end;
  logic [NumWrappers-1:0] restart_pending_q;
  logic [NumWrappers-1:0] segment_restart;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= '0;
    end else begin
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        mode_q[number] <= cfg_wrap_i[number].mode;
      end
    end
  end

  always_comb begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      mode_change[number] = mode_q[number] != cfg_wrap_i[number].mode;
      in_grant[number] = state_q != SchIdle && current_q == IdWidth'(number);
      grant_end[number] = request_fall && current_q == IdWidth'(number);
      segment_restart[number] = (mode_change[number] || restart_pending_q[number]) &&
          (!in_grant[number] || grant_end[number]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restart_pending_q <= '0;
    end else begin
      restart_pending_q <= (mode_change | restart_pending_q) & ~segment_restart;
    end
  end

  assign mode_change_o = mode_change;

  // next transparent segment of each wrapper, advanced by every segment that completes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      segment_q <= '0;
    end else begin
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (segment_restart[number]) begin
          segment_q[number] <= '0;
        end else if (complete && tte_mode && current_q == IdWidth'(number)) begin
          segment_q[number] <= segment_last ? '0 : segment_q[number] + 1'b1;
        end
      end
    end
  end

  // check bit of a test read: data parity xor address parity, over the width and the check bit
  mtb_data_t rsp_mask;

  assign rsp_mask = ~({MtbDataWidth{1'b1}} << (geometry_q.width + 1'b1));
  assign rsp_data_o = current_rdata;
  assign rsp_check_fail_o = (^(current_rdata & rsp_mask)) ^ (^head_addr);
  assign march_rsp_o = consume && !head_descriptor && !tte_mode;
  assign tte_rsp_o = consume && !head_descriptor && tte_mode;

  // engine control
  assign current_o = mtb_id_t'(current_q);
  assign skip_pause_o = active_slot[current_q].skip_pause;
  assign geometry_o = geometry_q;
  assign segment_o = segment_slot[current_q];
  assign march_start_o = start_q && !tte_mode;
  assign tte_start_o = start_q && tte_mode;
  assign abort_o = abort_q;

  // events; a test or segment completes when its release is sent without an error
  assign grant_timeout_o = state_q == SchRequest && !current_ack && grant_count_q == '0;
  assign test_done_o = complete;
  assign test_pass_o = pass_q;
  assign sweep_done_o = complete && tte_mode && segment_last;
  assign release_o = issue && issue_op == MtbRelease;
  assign release_keep_o = issue_keep;
  assign busy_o = |own_q;
  assign owned_o = test_phase;

  // per-wrapper views
  always_comb begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      if (state_q != SchIdle && current_q == IdWidth'(number)) begin
        if (state_q == SchRequest) begin
          state_o[number] = StatusRequesting;
        end else if (releasing) begin
          state_o[number] = StatusReleasing;
        end else begin
          state_o[number] = StatusOwned;
        end
      end else if (drain_q[number] != '0 || ack_q[number]) begin
        state_o[number] = StatusDrain;
      end else begin
        state_o[number] = StatusIdle;
      end
    end
  end

  assign active_o = active_q;
  assign next_segment_o = segment_q;

  logic unused_tracker;
  assign unused_tracker = ^{tracker_full, tracker_count};

endmodule
