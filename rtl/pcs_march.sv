module pcs_march
  import pcs_pkg::*;
#(
    parameter bit          WrapperPort = 1'b0,
    parameter int unsigned AddrWidth   = PhysAddrWidth,
    // the port's data width hides the package's data width, which is not used here
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned DataWidth   = WordWidth
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,
    pcs_cfg_if.engine cfg,
    pcs_test_if.march test,
    pcs_bank_if.engine bank,
    pcs_err_if.source err,
    input mtb_geometry_t geometry_i,
    input logic skip_pause_i,
    input mem_id_t mem_i,
    input logic abort_i
);

  localparam int unsigned OpIndexWidth = $clog2(MaxOps);
  localparam int unsigned OpCountWidth = 3;
  localparam int unsigned FailIndexWidth = $clog2(MaxFails);

  // a bank counts 34 rows of 32 words; a wrapper takes both counts from its geometry
  localparam int unsigned RowCountWidth = WrapperPort ? AddrWidth : PhysRowWidth;
  localparam int unsigned ColumnCountWidth = WrapperPort ? AddrWidth : ColumnWidth;
  localparam int unsigned LogWidth = WrapperPort ? AddrWidth : BankAddrWidth;

  typedef logic [DataWidth-1:0] data_word_t;
  typedef logic [RowCountWidth-1:0] row_count_t;
  typedef logic [ColumnCountWidth-1:0] column_count_t;
  typedef logic [AddrWidth-1:0] test_addr_t;
  typedef logic [LogWidth-1:0] log_word_t;
  typedef data_word_t [2**BgIndexWidth-1:0] data_table_t;

  // decoded element as the issue stage uses it
  typedef struct packed {
    logic                            pause;
    logic                            down;
    logic                            fast_row;
    logic [OpIndexWidth-1:0]         last_op;
    // padded to a power of two so that every index is defined
    march_op_t [2**OpIndexWidth-1:0] ops;
    logic [PauseWidth-1:0]           pause_length;
    logic [BgIndexWidth-1:0]         bg;
  } step_t;

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StDrain,
    StClear,
    StFlush,
    StDone
  } state_e;

  // the backgrounds of the package over the port width
  function automatic data_table_t data_table_init();
    data_table_t table_value;
    table_value = '0;
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
        table_value[index][bit_index] = (index == 0) ? 1'b0 : 1'((bit_index >> (index - 1)) & 1);
      end
    end
    return table_value;
  endfunction

  localparam data_table_t DataTable = data_table_init();

  function automatic step_t decode(element_t element, logic [BgIndexWidth-1:0] bg);
    step_t step;
    logic [OpCountWidth-1:0] count;
    step.pause = element[ElemPauseBit];
    step.down = element[ElemDownBit];
    step.fast_row = element[ElemFastRowBit];
    count = element[ElemOpCountLsb+:OpCountWidth];
    // counts of 0 and 7 cannot be committed, clamp them anyway
    if (count == '0) begin
      step.last_op = '0;
    end else if (count > OpCountWidth'(MaxOps)) begin
      step.last_op = OpIndexWidth'(MaxOps - 1);
    end else begin
      step.last_op = OpIndexWidth'(count - 1'b1);
    end
    step.ops = '0;
    for (int unsigned index = 0; index < MaxOps; index++) begin
      step.ops[index] = element_op(element, index);
    end
    step.pause_length = element[ElemPauseLsb+:PauseWidth];
    step.bg = bg;
    return step;
  endfunction

  function automatic logic [ElementIndexWidth-1:0] first_element(logic [MaxElements-1:0] mask);
    logic [ElementIndexWidth-1:0] index;
    index = '0;
    for (int unsigned bit_index = MaxElements; bit_index > 0; bit_index--) begin
      if (mask[bit_index-1]) begin
        index = ElementIndexWidth'(bit_index - 1);
      end
    end
    return index;
  endfunction

  function automatic logic [BgIndexWidth-1:0] first_bg(logic [NumBackgrounds-1:0] mask);
    logic [BgIndexWidth-1:0] index;
    index = '0;
    for (int unsigned bit_index = NumBackgrounds; bit_index > 0; bit_index--) begin
      if (mask[bit_index-1]) begin
        index = BgIndexWidth'(bit_index - 1);
      end
    end
    return index;
  endfunction

  // latched program
  state_e                                state_q;
  logic                                  busy_q;
  logic                                  done_q;
  logic                                  pass_q;
  logic                                  wake_q;
  bank_id_t                              bank_q;
  row_count_t                            last_row_q;
  column_count_t                         last_column;
  element_t      [      MaxElements-1:0] program_q;
  logic          [   NumBackgrounds-1:0] bg_mask_q;
  logic          [      MaxElements-1:0] run_first_q;
  logic          [      MaxElements-1:0] run_other_q;
  data_word_t                            data_mask;
  data_word_t                            clear_check;

  // element pointer, pending element and issue stage
  logic                                  pointer_start_q;
  logic                                  pointer_valid_q;
  logic                                  pointer_first_q;
  logic          [ElementIndexWidth-1:0] pointer_element_q;
  logic          [     BgIndexWidth-1:0] pointer_bg_q;
  logic                                  pending_valid_q;
  step_t                                 pending_q;
  logic                                  current_valid_q;
  step_t                                 current_q;
  row_count_t                            current_row_q;
  column_count_t                         current_column_q;
  logic          [     OpIndexWidth-1:0] current_op_q;

  // bank requests
  logic                                  request_rd_q;
  logic                                  request_wr_q;
  test_addr_t                            request_addr_q;
  data_word_t                            request_data_q;
  logic          [     BgIndexWidth-1:0] request_bg_q;
  logic                                  request_invert_q;

  // read compare and fail log
  logic                                  check_fail;
  logic                                  compare_logical;
  test_addr_t                            check_addr;
  logic                                  drain_idle;
  logic                                  issue_hold;
  logic                                  compare_fail_q;
  test_addr_t                            compare_addr_q;
  logic                                  insert_valid_q;
  logic                                  insert_hit_q;
  log_word_t                             insert_addr_q;
  logic          [         MaxFails-1:0] log_valid_q;
  log_word_t     [         MaxFails-1:0] log_word_q;
  logic          [   FailCountWidth-1:0] log_count_q;
  logic                                  log_overflow_q;
  row_set_t                              fail_rows;
  logic                                  failed_q;
  logic                                  err_valid_q;
  test_addr_t                            err_addr_q;
  mem_id_t                               err_mem;

  logic                                  accept;
  logic                                  abort;
  logic                                  start_skip_pause;
  element_t      [      MaxElements-1:0] start_program;
  logic          [ElementIndexWidth-1:0] start_last;
  logic          [   NumBackgrounds-1:0] start_backgrounds;
  logic          [      MaxElements-1:0] cfg_in_range;
  logic          [      MaxElements-1:0] cfg_runs;
  logic          [      MaxElements-1:0] cfg_first_only;

  assign accept = test.start && !busy_q && !abort;

  // a pause of zero cycles is left out of the run masks like an element past
  // the last, so every element the issue stage takes lasts at least one cycle.
  // A boot test, or a wrapper test that skips pauses, leaves out every pause.
  always_comb begin
    for (int unsigned index = 0; index < MaxElements; index++) begin
      cfg_in_range[index] = ElementIndexWidth'(index) <= start_last;
      cfg_runs[index] = !start_program[index][ElemPauseBit] ||
          (!start_skip_pause && start_program[index][ElemPauseLsb+:PauseWidth] != '0);
      cfg_first_only[index] = start_program[index][ElemFirstBgBit];
    end
  end

  // next element position
  logic [      MaxElements-1:0] run_mask;
  logic [      MaxElements-1:0] run_above;
  logic [   NumBackgrounds-1:0] bg_above;
  logic                         next_valid;
  logic                         next_first;
  logic [ElementIndexWidth-1:0] next_element;
  logic [     BgIndexWidth-1:0] next_bg;

  always_comb begin
    run_mask = pointer_first_q ? run_first_q : run_other_q;
    for (int unsigned index = 0; index < MaxElements; index++) begin
      run_above[index] = run_mask[index] && (ElementIndexWidth'(index) > pointer_element_q);
    end
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      bg_above[index] = bg_mask_q[index] && (BgIndexWidth'(index) > pointer_bg_q);
    end

    if (pointer_start_q) begin
      next_valid = (bg_mask_q != '0) && (run_first_q != '0);
      next_first = 1'b1;
      next_element = first_element(run_first_q);
      next_bg = first_bg(bg_mask_q);
    end else if (run_above != '0) begin
      next_valid = 1'b1;
      next_first = pointer_first_q;
      next_element = first_element(run_above);
      next_bg = pointer_bg_q;
    end else begin
      next_valid = (bg_above != '0) && (run_other_q != '0);
      next_first = 1'b0;
      next_element = first_element(run_other_q);
      next_bg = first_bg(bg_above);
    end
  end

  // issue stage
  march_op_t     op;
  test_addr_t    issue_addr;
  logic          issue_skip;
  logic          issue_read_slot;
  logic          issue_rd;
  logic          issue_wr;
  logic          row_end;
  logic          column_end;
  row_count_t    row_next;
  column_count_t column_next;
  logic          word_last;
  logic          op_last;
  logic          current_finish;
  logic          current_load;
  logic          pending_load;
  logic          program_end;

  always_comb begin
    op = current_q.ops[current_op_q];
    issue_read_slot = current_valid_q && !current_q.pause && !op.write && !issue_hold;
    issue_rd = issue_read_slot && !issue_skip;
    issue_wr = current_valid_q && !current_q.pause && !issue_skip && op.write;

    // row and column counters, each counting in the element's direction
    row_end = current_q.down ? (current_row_q == '0) : (current_row_q == last_row_q);
    column_end = current_q.down ? (current_column_q == '0) : (current_column_q == last_column);
    if (row_end) begin
      row_next = current_q.down ? last_row_q : '0;
    end else begin
      row_next = current_q.down ? current_row_q - 1'b1 : current_row_q + 1'b1;
    end
    // a bank's five-bit column wraps by itself
    if (WrapperPort && column_end) begin
      column_next = current_q.down ? last_column : '0;
    end else begin
      column_next = current_q.down ? current_column_q - 1'b1 : current_column_q + 1'b1;
    end

    word_last = row_end && column_end;
    op_last   = current_op_q == current_q.last_op;
    if (current_q.pause) begin
      current_finish = current_valid_q && (current_q.pause_length == PauseWidth'(1));
    end else begin
      current_finish = current_valid_q && !issue_hold && word_last && op_last;
    end

    current_load = pending_valid_q && (!current_valid_q || current_finish);
    pending_load = pointer_valid_q && (!pending_valid_q || current_load);
    program_end = (state_q == StRun) && !pointer_start_q && !pointer_valid_q && !pending_valid_q &&
        (!current_valid_q || current_finish);
  end

  // memory-specific parts
  if (!WrapperPort) begin : g_bank
    // wake check: one ascending read of background 0 over the logical rows, no clear
    localparam element_t WakeElement = element_t'(1 << ElemOpCountLsb);
    localparam logic [NumBackgrounds-1:0] WakeBackgrounds = NumBackgrounds'(1);

    // read pipeline empty; a skipped read holds the drain as an issued one would, so that a
    // test takes the same time with or without skipped rows
    logic                                               slot_request_q;
    logic       [BankReadLatency-1:0]                   slot_expect_q;
    logic       [BankReadLatency-1:0]                   expect_valid_q;
    test_addr_t [BankReadLatency-1:0]                   expect_addr_q;
    logic       [BankReadLatency-1:0][BgIndexWidth-1:0] expect_bg_q;
    logic       [BankReadLatency-1:0]                   expect_invert_q;
    row_set_t                                           fail_rows_q;
    logic       [      SpareRows-1:0]                   skip_q;

    // program source: the wake element for a wake check, the reset value for a boot test
    always_comb begin
      for (int unsigned index = 0; index < MaxElements; index++) begin
        if (test.wake) begin
          start_program[index] = (index == 0) ? WakeElement : '0;
        end else if (test.boot) begin
          start_program[index] = default_march_element(index);
        end else begin
          start_program[index] = cfg.march_program[index];
        end
      end
      if (test.wake) begin
        start_last = '0;
        start_backgrounds = WakeBackgrounds;
      end else begin
        start_last = test.boot ? DefaultMarchLast : cfg.march_last;
        start_backgrounds = test.boot ? DefaultMarchBackgrounds : cfg.march_backgrounds;
      end
    end

    assign start_skip_pause = test.boot;
    assign abort = 1'b0;
    assign issue_hold = 1'b0;
    assign last_column = '1;
    assign data_mask = '1;
    assign clear_check = '0;
    assign err_mem = mem_id_t'(bank_q);

    always_comb begin
      issue_addr = {current_row_q, current_column_q};
      // rows 32 and 33 are the only rows with the top bit set
      issue_skip = current_row_q[RowWidth] && skip_q[current_row_q[0]];
    end

    // row range and spare test rows of the test
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wake_q <= 1'b0;
        last_row_q <= '0;
        skip_q <= '0;
      end else if (accept) begin
        wake_q <= test.wake;
        if (test.spare_rows && !test.wake) begin
          last_row_q <= phys_row_t'(PhysRows - 1);
          skip_q <= test.skip_rows;
        end else begin
          last_row_q <= phys_row_t'(LogicalRows - 1);
          skip_q <= '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        slot_request_q <= 1'b0;
        slot_expect_q  <= '0;
      end else begin
        slot_request_q <= issue_read_slot;
        slot_expect_q  <= {slot_expect_q[BankReadLatency-2:0], slot_request_q};
      end
    end

    assign drain_idle = !slot_request_q && (slot_expect_q == '0);

    // expected value delay line, aligned with the read return
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        expect_valid_q <= '0;
        expect_addr_q <= '0;
        expect_bg_q <= '0;
        expect_invert_q <= '0;
      end else begin
        expect_valid_q <= {expect_valid_q[BankReadLatency-2:0], request_rd_q};
        expect_addr_q <= {expect_addr_q[BankReadLatency-2:0], request_addr_q};
        expect_bg_q <= {expect_bg_q[BankReadLatency-2:0], request_bg_q};
        expect_invert_q <= {expect_invert_q[BankReadLatency-2:0], request_invert_q};
      end
    end

    // compare, a missing return counts as a failure
    data_word_t expected;

    always_comb begin
      expected = DataTable[expect_bg_q[BankReadLatency-1]] ^
          {DataWidth{expect_invert_q[BankReadLatency-1]}};
      check_fail = expect_valid_q[BankReadLatency-1] && (!bank.rd_valid || (bank.rd_data != expected));
      check_addr = expect_addr_q[BankReadLatency-1];
    end

    // failing rows, spare rows included
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fail_rows_q <= '0;
      end else if (accept) begin
        fail_rows_q <= '0;
      end else if (compare_fail_q) begin
        fail_rows_q[compare_addr_q[PhysAddrWidth-1:ColumnWidth]] <= 1'b1;
      end
    end

    assign fail_rows = fail_rows_q;
    assign compare_logical = compare_addr_q[PhysAddrWidth-1:ColumnWidth] < phys_row_t'(LogicalRows);

    // only the wrapper instance takes the geometry, pause skip, memory id and abort
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wrapper;
    assign unused_wrapper = ^{geometry_i, skip_pause_i, mem_i, abort_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_wrapper
    localparam int unsigned ShiftWidth = WrapLog2Width;

    // read queue: a round trip of up to 30 cycles from the request flop to rd_valid runs without
    // a stall, which covers the bus's 16 cycles with the registers of both ends; a power of two,
    // so that every pointer value names an entry
    localparam int unsigned ReadQueueDepth = 2 * MtbRoundTripMax;
    localparam int unsigned ReadQueueIndexWidth = $clog2(ReadQueueDepth);
    localparam int unsigned ReadQueueCountWidth = $clog2(ReadQueueDepth + 1);

    typedef struct packed {
      test_addr_t              addr;
      logic [BgIndexWidth-1:0] bg;
      logic                    invert;
    } queue_entry_t;

    logic          [         ShiftWidth-1:0] shift_q;
    column_count_t                           last_column_q;
    data_word_t                              data_mask_q;
    data_word_t                              check_bit_q;
    mem_id_t                                 mem_q;
    queue_entry_t  [     ReadQueueDepth-1:0] queue_q;
    logic          [ReadQueueIndexWidth-1:0] queue_write_q;
    logic          [ReadQueueIndexWidth-1:0] queue_read_q;
    logic          [ReadQueueCountWidth-1:0] queue_count_q;
    logic                                    return_valid_q;
    data_word_t                              return_data_q;
    data_word_t                              return_expected_q;
    test_addr_t                              return_addr_q;

    assign start_program = cfg.march_program;
    assign start_last = cfg.march_last;
    assign start_backgrounds = cfg.march_backgrounds;
    assign start_skip_pause = skip_pause_i;
    assign abort = abort_i;
    assign last_column = last_column_q;
    assign data_mask = data_mask_q;
    assign err_mem = mem_q;
    assign wake_q = 1'b0;
    assign fail_rows = '0;
    assign compare_logical = 1'b1;

    // geometry of the test: words 2**words_log2 in rows of 2**row_log2, and width + 1 bits
    logic [ShiftWidth-1:0] words_log2;
    logic [ShiftWidth-1:0] row_log2;

    always_comb begin
      words_log2 = (geometry_i.words_log2 > ShiftWidth'(AddrWidth)) ?
          ShiftWidth'(AddrWidth) : geometry_i.words_log2;
      row_log2 = (geometry_i.row_log2 > words_log2) ? words_log2 : geometry_i.row_log2;
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        shift_q <= '0;
        last_row_q <= '0;
        last_column_q <= '0;
        data_mask_q <= '0;
        check_bit_q <= '0;
        mem_q <= '0;
      end else if (accept) begin
        shift_q <= row_log2;
        for (int unsigned index = 0; index < AddrWidth; index++) begin
          last_row_q[index] <= ShiftWidth'(index) < words_log2 - row_log2;
          last_column_q[index] <= ShiftWidth'(index) < row_log2;
        end
        for (int unsigned index = 0; index < DataWidth; index++) begin
          data_mask_q[index] <= WrapWidthWidth'(index) <= geometry_i.width;
          check_bit_q[index] <= WrapWidthWidth'(index) == geometry_i.width;
        end
        mem_q <= mem_i;
      end
    end

    // the row count sits above the column bits
    always_comb begin
      issue_addr = test_addr_t'(current_row_q << shift_q) | test_addr_t'(current_column_q);
      issue_skip = 1'b0;
    end

    // the clear leaves words that pass the wrapper's functional read check: zero data and the
    // address parity in the check bit
    assign clear_check = (state_q == StClear) ? ({DataWidth{^issue_addr}} & check_bit_q) : '0;

    // read queue: expected values in request order, taken by rd_valid; the issue stage holds a
    // read rather than let the queue overflow
    logic         queue_push;
    logic         queue_pop;
    queue_entry_t queue_head;

    always_comb begin
      queue_push = request_rd_q;
      queue_pop = bank.rd_valid && (queue_count_q != '0);
      queue_head = queue_q[queue_read_q];
      issue_hold = current_valid_q && !current_q.pause && !op.write &&
          ((queue_count_q == ReadQueueCountWidth'(ReadQueueDepth)) ||
           (queue_count_q == ReadQueueCountWidth'(ReadQueueDepth - 1) && request_rd_q));
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        queue_write_q <= '0;
        queue_read_q  <= '0;
        queue_count_q <= '0;
      end else if (abort || accept) begin
        queue_write_q <= '0;
        queue_read_q  <= '0;
        queue_count_q <= '0;
      end else begin
        if (queue_push) begin
          queue_write_q <= (queue_write_q == ReadQueueIndexWidth'(ReadQueueDepth - 1)) ?
              '0 : queue_write_q + 1'b1;
        end
        if (queue_pop) begin
          queue_read_q <= (queue_read_q == ReadQueueIndexWidth'(ReadQueueDepth - 1)) ?
              '0 : queue_read_q + 1'b1;
        end
        queue_count_q <= queue_count_q + ReadQueueCountWidth'(queue_push) -
            ReadQueueCountWidth'(queue_pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (queue_push) begin
        queue_q[queue_write_q] <= '{
            addr: request_addr_q,
            bg: request_bg_q,
            invert: request_invert_q
        };
      end
    end

    // read data and its expected word registered before the compare
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        return_valid_q <= 1'b0;
      end else begin
        return_valid_q <= queue_pop && !abort;
      end
    end

    always_ff @(posedge clk_i) begin
      if (queue_pop) begin
        return_data_q <= bank.rd_data;
        return_expected_q <= DataTable[queue_head.bg] ^ {DataWidth{queue_head.invert}};
        return_addr_q <= queue_head.addr;
      end
    end

    assign drain_idle = (queue_count_q == '0) && !request_rd_q && !return_valid_q;

    always_comb begin
      check_fail = return_valid_q && (((return_data_q ^ return_expected_q) & data_mask_q) != '0);
      check_addr = return_addr_q;
    end

    // the memory-specific test fields stay low at the wrapper instance
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_test;
    assign unused_test = ^{test.boot, test.spare_rows, test.skip_rows, test.wake};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  logic compare_idle;

  assign compare_idle = drain_idle && !compare_fail_q && !insert_valid_q;

  // control
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      bank_q <= '0;
      bg_mask_q <= '0;
      run_first_q <= '0;
      run_other_q <= '0;
    end else if (abort) begin
      state_q <= StIdle;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (accept) begin
            state_q <= StRun;
            busy_q <= 1'b1;
            pass_q <= 1'b0;
            bank_q <= test.bank;
            bg_mask_q <= start_backgrounds;
            run_first_q <= cfg_in_range & cfg_runs;
            run_other_q <= cfg_in_range & cfg_runs & ~cfg_first_only;
          end
        end
        StRun: begin
          if (program_end) begin
            state_q <= StDrain;
          end
        end
        StDrain: begin
          // a wrapper is cleared whatever the outcome, since its contents are lost anyway
          if (compare_idle) begin
            if (failed_q && !WrapperPort) begin
              state_q <= StDone;
              done_q  <= 1'b1;
            end else if (wake_q) begin
              // a wake check leaves the cleared bank as it found it
              state_q <= StDone;
              done_q  <= 1'b1;
              pass_q  <= 1'b1;
            end else begin
              state_q <= StClear;
            end
          end
        end
        StClear: begin
          if (current_finish) begin
            state_q <= StFlush;
          end
        end
        StFlush: begin
          // the last clearing write is in the request flops now
          state_q <= StDone;
          done_q  <= 1'b1;
          pass_q  <= !(WrapperPort && failed_q);
        end
        default: begin
          state_q <= StIdle;
          busy_q  <= 1'b0;
        end
      endcase
    end
  end

  // program latch, data only
  always_ff @(posedge clk_i) begin
    if (accept) begin
      program_q <= start_program;
    end
  end

  // element pointer and pending element
  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      pointer_start_q <= 1'b0;
      pointer_valid_q <= '0;
      pointer_first_q <= 1'b0;
      pointer_element_q <= '0;
      pointer_bg_q <= '0;
      pending_valid_q <= 1'b0;
      pending_q <= '0;
    end else if (accept) begin
      pointer_start_q <= 1'b1;
      pointer_valid_q <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      if (pointer_start_q || pending_load) begin
        pointer_start_q <= 1'b0;
        pointer_valid_q <= next_valid;
        pointer_first_q <= next_first;
        pointer_element_q <= next_element;
        pointer_bg_q <= next_bg;
      end
      if (pending_load) begin
        pending_valid_q <= 1'b1;
        pending_q <= decode(program_q[pointer_element_q], pointer_bg_q);
      end else if (current_load) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  // issue stage state
  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      current_valid_q <= 1'b0;
      current_q <= '0;
      current_row_q <= '0;
      current_column_q <= '0;
      current_op_q <= '0;
    end else if (state_q == StDrain && compare_idle && (WrapperPort || !failed_q) && !wake_q) begin
      // clear: one write of the zero background per word
      current_valid_q <= 1'b1;
      current_q <= '0;
      current_q.ops[0].write <= 1'b1;
      current_row_q <= '0;
      current_column_q <= '0;
      current_op_q <= '0;
    end else if (current_load) begin
      current_valid_q <= 1'b1;
      current_q <= pending_q;
      current_row_q <= pending_q.down ? last_row_q : '0;
      current_column_q <= pending_q.down ? last_column : '0;
      current_op_q <= '0;
    end else if (current_finish) begin
      current_valid_q <= 1'b0;
    end else if (current_valid_q && !issue_hold) begin
      if (current_q.pause) begin
        current_q.pause_length <= current_q.pause_length - 1'b1;
      end else if (op_last) begin
        current_op_q <= '0;
        if (current_q.fast_row || column_end) begin
          current_row_q <= row_next;
        end
        if (!current_q.fast_row || row_end) begin
          current_column_q <= column_next;
        end
      end else begin
        current_op_q <= current_op_q + 1'b1;
      end
    end
  end

  // bank request flops
  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      request_rd_q <= 1'b0;
      request_wr_q <= 1'b0;
      request_addr_q <= '0;
      request_data_q <= '0;
      request_bg_q <= '0;
      request_invert_q <= 1'b0;
    end else begin
      request_rd_q <= issue_rd;
      request_wr_q <= issue_wr;
      if (issue_rd || issue_wr) begin
        request_addr_q <= issue_addr;
        request_data_q <= ((DataTable[current_q.bg] ^ {DataWidth{op.invert}}) & data_mask) | clear_check;
        request_bg_q <= current_q.bg;
        request_invert_q <= op.invert;
      end
    end
  end

  assign bank.rd_en   = request_rd_q;
  assign bank.rd_bank = bank_q;
  assign bank.rd_addr = request_addr_q;
  assign bank.wr_en   = request_wr_q;
  assign bank.wr_bank = bank_q;
  assign bank.wr_addr = request_addr_q;
  assign bank.wr_data = request_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      compare_fail_q <= 1'b0;
      compare_addr_q <= '0;
    end else begin
      compare_fail_q <= check_fail;
      compare_addr_q <= check_addr;
    end
  end

  // failing words, with the spare rows of a bank kept out of the word log
  log_word_t compare_word;

  assign compare_word = compare_addr_q[LogWidth-1:0];

  // fail log lookup; the entry being inserted this cycle is not in the log yet,
  // so a word failing in consecutive reads is matched against it directly
  logic [MaxFails-1:0] log_match;
  logic                insert_new;
  logic                insert_match;

  always_comb begin
    for (int unsigned index = 0; index < MaxFails; index++) begin
      log_match[index] = log_valid_q[index] && (log_word_q[index] == compare_word);
    end
    insert_new   = insert_valid_q && !insert_hit_q;
    insert_match = insert_new && (insert_addr_q == compare_word);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      insert_valid_q <= 1'b0;
      insert_hit_q   <= 1'b0;
      insert_addr_q  <= '0;
    end else begin
      insert_valid_q <= compare_fail_q && compare_logical;
      insert_hit_q   <= (log_match != '0) || insert_match;
      insert_addr_q  <= compare_word;
    end
  end

  // fail log insert; an abort leaves the log as it stands
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      log_valid_q <= '0;
      log_word_q <= '0;
      log_count_q <= '0;
      log_overflow_q <= 1'b0;
      failed_q <= 1'b0;
    end else if (accept) begin
      log_valid_q <= '0;
      log_word_q <= '0;
      log_count_q <= '0;
      log_overflow_q <= 1'b0;
      failed_q <= 1'b0;
    end else if (!abort) begin
      if (compare_fail_q) begin
        failed_q <= 1'b1;
      end
      if (insert_new) begin
        if (log_count_q == FailCountWidth'(MaxFails)) begin
          log_overflow_q <= 1'b1;
        end else begin
          log_valid_q[log_count_q[FailIndexWidth-1:0]] <= 1'b1;
          log_word_q[log_count_q[FailIndexWidth-1:0]] <= insert_addr_q;
          log_count_q <= log_count_q + 1'b1;
        end
      end
    end
  end

  // march_fail reports: a bank reports its first failing compare once per test, a wrapper every
  // word as it enters the fail log, so that the logger gets the whole log in log order
  logic       report_now;
  test_addr_t report_word;

  if (WrapperPort) begin : g_report_log
    assign report_now  = insert_new && (log_count_q != FailCountWidth'(MaxFails));
    assign report_word = test_addr_t'(insert_addr_q);
  end else begin : g_report_first
    logic reported_q;

    assign report_now  = compare_fail_q && !reported_q;
    assign report_word = compare_addr_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || accept) begin
        reported_q <= 1'b0;
      end else if (compare_fail_q) begin
        reported_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_addr_q  <= '0;
    end else begin
      err_valid_q <= report_now && !abort;
      if (report_now) begin
        err_addr_q <= report_word;
      end
    end
  end

  assign err.valid = err_valid_q;
  assign err.err_class = ErrMarchFail;
  assign err.mem = err_mem;
  assign err.addr = ref_addr_t'(err_addr_q);
  assign err.syndrome = '0;

  assign test.busy = busy_q;
  assign test.done = done_q;
  assign test.pass = pass_q;
  assign test.fail_count = log_count_q;
  assign test.fail_overflow = log_overflow_q;
  assign test.fail_word = log_word_q;
  assign test.fail_rows = fail_rows;

endmodule
