module pcs_wrap_test_status
  import pcs_pkg::*;
#(
    parameter int unsigned NumWrappers = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // from the scheduler
    input mtb_id_t current_i,
    input wrap_cfg_t [NumWrappers-1:0] cfg_wrap_i,
    input logic [NumWrappers-1:0] mode_change_i,
    input wrap_cfg_t [NumWrappers-1:0] active_i,
    input logic [NumWrappers-1:0][2:0] state_i,
    input logic [NumWrappers-1:0][SegmentIdWidth-1:0] next_segment_i,
    input logic [NumWrappers-1:0] protocol_i,
    input check_t [NumWrappers-1:0] reason_i,
    input logic [NumWrappers-1:0] read_error_i,
    input logic grant_timeout_i,
    input logic test_done_i,
    input logic test_pass_i,
    input logic sweep_done_i,
    input logic release_i,
    input logic release_keep_i,
    input logic fail_i,
    input mtb_addr_t fail_word_i,

    // register views and the controller's own reports
    output logic [NumWrappers-1:0][31:0] status_o,
    output logic [NumWrappers-1:0][31:0] done_o,
    output logic [NumWrappers-1:0][31:0] fails_o,
    output logic [NumWrappers-1:0][31:0] last_fail_o,
    output logic [NumWrappers-1:0][31:0] errors_o,
    output logic [NumWrappers-1:0][31:0] active_o,
    output logic err_valid_o,
    output err_class_e err_class_o,
    output mem_id_t err_mem_o,
    output check_t err_syndrome_o
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned ReasonWidth = 4;
  localparam int unsigned PrescaleWidth = 10;
  localparam logic [CountWidth-1:0] CountMax = '1;

  // counters of each wrapper
  localparam int unsigned CountTests = 0;
  localparam int unsigned CountSweeps = 1;
  localparam int unsigned CountFails = 2;
  localparam int unsigned CountReadErrors = 3;
  localparam int unsigned CountGrantTimeouts = 4;
  localparam int unsigned CountProtocol = 5;
  localparam int unsigned NumCounts = 6;

  // report kinds, in the order they are sent
  localparam int unsigned KindProtocol = 0;
  localparam int unsigned KindRead = 1;
  localparam int unsigned KindOverdue = 2;
  localparam int unsigned NumKinds = 3;

  logic [NumWrappers-1:0] current;

  always_comb begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      current[number] = current_i == mtb_id_t'(number);
    end
  end

  // deadlines, in ticks of a free-running 1,024-cycle prescaler counted from the latest restart,
  // so a wrapper is overdue between 1,024 * (D - 1) and 1,024 * D cycles after it
  logic [PrescaleWidth-1:0]                        prescale_q;
  logic [  NumWrappers-1:0][WrapDeadlineWidth-1:0] units_q;
  logic [  NumWrappers-1:0]                        overdue_q;
  logic                                            tick;
  logic [  NumWrappers-1:0]                        on;
  logic [  NumWrappers-1:0]                        complete;
  logic [  NumWrappers-1:0]                        restart;
  logic [  NumWrappers-1:0]                        expire;

  assign tick = &prescale_q;

  always_comb begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      on[number] = cfg_wrap_i[number].mode == WrapMarch ||
          cfg_wrap_i[number].mode == WrapTransparent;
      if (active_i[number].mode == WrapTransparent) begin
        complete[number] = current[number] && sweep_done_i;
      end else begin
        complete[number] = current[number] && test_done_i;
      end
      restart[number] = mode_change_i[number] || complete[number];
      expire[number] = on[number] && !restart[number] && !overdue_q[number] && tick &&
          cfg_wrap_i[number].deadline != '0 &&
          {1'b0, units_q[number]} + 1'b1 >= {1'b0, cfg_wrap_i[number].deadline};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      units_q <= '0;
      overdue_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (restart[number] || !on[number]) begin
          units_q[number] <= '0;
        end else if (tick && units_q[number] != '1) begin
          units_q[number] <= units_q[number] + 1'b1;
        end
        if (restart[number]) begin
          overdue_q[number] <= 1'b0;
        end else if (expire[number]) begin
          overdue_q[number] <= 1'b1;
        end
      end
    end
  end

  // counts, saturating
  logic [NumCounts-1:0][NumWrappers-1:0] count_event;

  always_comb begin
    count_event[CountTests] = current & {NumWrappers{test_done_i}};
    count_event[CountFails] = current & {NumWrappers{test_done_i && !test_pass_i}};
    count_event[CountReadErrors] = read_error_i;
    count_event[CountGrantTimeouts] = current & {NumWrappers{grant_timeout_i}};
    count_event[CountProtocol] = protocol_i;
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      if (active_i[number].mode == WrapTransparent) begin
        count_event[CountSweeps][number] = current[number] && sweep_done_i;
      end else begin
        count_event[CountSweeps][number] = current[number] && test_done_i && test_pass_i;
      end
    end
  end

  logic [NumCounts-1:0][NumWrappers-1:0][CountWidth-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NumCounts; kind++) begin
        for (int unsigned number = 0; number < NumWrappers; number++) begin
          if (count_event[kind][number] && count_q[kind][number] != CountMax) begin
            count_q[kind][number] <= count_q[kind][number] + 1'b1;
          end
        end
      end
    end
  end

  // outcome of the latest grant, reason and failing word
  logic      [NumWrappers-1:0]                  failed_q;
  logic      [NumWrappers-1:0]                  kept_q;
  logic      [NumWrappers-1:0][ReasonWidth-1:0] reason_q;
  logic      [NumWrappers-1:0]                  fail_valid_q;
  mtb_addr_t [NumWrappers-1:0]                  fail_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed_q <= '0;
      kept_q <= '0;
      reason_q <= '0;
      fail_valid_q <= '0;
      fail_word_q <= '0;
    end else begin
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (current[number] && test_done_i) begin
          failed_q[number] <= !test_pass_i;
        end
        if (current[number] && release_i) begin
          kept_q[number] <= release_keep_i;
        end
        if (protocol_i[number]) begin
          reason_q[number] <= ReasonWidth'(reason_i[number]);
        end
        if (current[number] && fail_i) begin
          fail_valid_q[number] <= 1'b1;
          fail_word_q[number]  <= fail_word_i;
        end
      end
    end
  end

  // register views
  always_comb begin
    for (int unsigned number = 0; number < NumWrappers; number++) begin
      status_o[number] = '0;
      status_o[number][2:0] = state_i[number];
      status_o[number][3] = overdue_q[number];
      status_o[number][4] = failed_q[number];
      status_o[number][5] = kept_q[number];
      status_o[number][15:8] = next_segment_i[number];
      status_o[number][19:16] = reason_q[number];
      done_o[number] = {count_q[CountSweeps][number], count_q[CountTests][number]};
      fails_o[number] = {count_q[CountReadErrors][number], count_q[CountFails][number]};
      last_fail_o[number] = {fail_valid_q[number], 19'd0, fail_word_q[number]};
      errors_o[number] = {count_q[CountProtocol][number], count_q[CountGrantTimeouts][number]};
      active_o[number] = '0;
      active_o[number][1:0] = active_i[number].mode;
      active_o[number][2] = active_i[number].skip_pause;
      active_o[number][31:16] = active_i[number].deadline;
    end
  end

  // pending reports, sent one a cycle; the kinds take turns, so that each kind with a report
  // pending is sent within three cycles whatever the others do, and the lowest wrapper goes first
  // within a kind
  logic [NumKinds-1:0][NumWrappers-1:0] pending_q;
  logic [NumKinds-1:0][NumWrappers-1:0] detect;
  logic [NumKinds-1:0][NumWrappers-1:0] grant;
  logic [NumKinds-1:0] kind_pending;
  logic [NumKinds-1:0] kind_turn_q;
  logic [NumKinds-1:0] kind_pick;
  check_t [NumWrappers-1:0] pending_reason_q;
  err_class_e grant_class;
  mem_id_t grant_mem;
  check_t grant_syndrome;

  assign detect[KindProtocol] = protocol_i;
  assign detect[KindRead] = read_error_i;
  assign detect[KindOverdue] = expire;

  // the kind whose turn it is, else the next pending one after it
  always_comb begin
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      kind_pending[kind] = |pending_q[kind];
    end
    kind_pick = '0;
    for (int unsigned offset = NumKinds; offset > 0; offset--) begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        if (kind_turn_q[kind] && kind_pending[(kind+offset-1)%NumKinds]) begin
          kind_pick = '0;
          kind_pick[(kind+offset-1)%NumKinds] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant = '0;
    grant_class = ErrWrapProtocol;
    grant_mem = MemIdWrapperBase;
    grant_syndrome = '0;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      logic pending_before;
      pending_before = 1'b0;
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        grant[kind][number] = kind_pick[kind] && pending_q[kind][number] && !pending_before;
        pending_before = pending_before || pending_q[kind][number];
        if (grant[kind][number]) begin
          grant_mem = MemIdWrapperBase + mem_id_t'(number);
          case (kind)
            KindProtocol: begin
              grant_class = ErrWrapProtocol;
              grant_syndrome = pending_reason_q[number];
            end
            KindRead: grant_class = ErrWrapRead;
            default:  grant_class = ErrWrapOverdue;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_turn_q <= NumKinds'(1);
    end else begin
      kind_turn_q <= {kind_turn_q[NumKinds-2:0], kind_turn_q[NumKinds-1]};
    end
  end

  logic       err_valid_q;
  err_class_e err_class_q;
  mem_id_t    err_mem_q;
  check_t     err_syndrome_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pending_reason_q <= '0;
      err_valid_q <= 1'b0;
      err_class_q <= ErrWrapProtocol;
      err_mem_q <= '0;
      err_syndrome_q <= '0;
    end else begin
      pending_q <= (pending_q & ~grant) | detect;
      for (int unsigned number = 0; number < NumWrappers; number++) begin
        if (protocol_i[number]) begin
          pending_reason_q[number] <= reason_i[number];
        end
      end
      err_valid_q <= |pending_q;
      err_class_q <= grant_class;
      err_mem_q <= grant_mem;
      err_syndrome_q <= grant_syndrome;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_class_o = err_class_q;
  assign err_mem_o = err_mem_q;
  assign err_syndrome_o = err_syndrome_q;

endmodule
