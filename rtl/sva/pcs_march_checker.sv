module pcs_march_checker
  import pcs_pkg::*;
#(
    parameter  bit          WrapperPort = 1'b0,
    parameter  int unsigned AddrWidth   = PhysAddrWidth,
    // the port's data width hides the package's data width, which is not used here
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned DataWidth   = WordWidth,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned LogWidth    = WrapperPort ? AddrWidth : BankAddrWidth
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                start_i,
    input bank_id_t                                            bank_i,
    input logic                                                boot_i,
    input logic                                                spare_rows_i,
    input logic          [        SpareRows-1:0]               skip_rows_i,
    input logic                                                wake_i,
    input logic                                                busy_i,
    input logic                                                done_i,
    input logic                                                pass_i,
    input logic          [   FailCountWidth-1:0]               fail_count_i,
    input logic                                                fail_overflow_i,
    input logic          [         MaxFails-1:0][LogWidth-1:0] fail_word_i,
    input row_set_t                                            fail_rows_i,
    input logic                                                rd_en_i,
    input bank_id_t                                            rd_bank_i,
    input logic          [        AddrWidth-1:0]               rd_addr_i,
    input logic                                                wr_en_i,
    input bank_id_t                                            wr_bank_i,
    input logic          [        AddrWidth-1:0]               wr_addr_i,
    input logic          [        DataWidth-1:0]               wr_data_i,
    input logic                                                rd_valid_i,
    input logic                                                err_valid_i,
    input mem_id_t                                             err_mem_i,
    input ref_addr_t                                           err_addr_i,
    input element_t      [      MaxElements-1:0]               program_i,
    input logic          [ElementIndexWidth-1:0]               last_i,
    input logic                                                pausing_i,
    input logic          [        AddrWidth-1:0]               request_addr_i,
    input mtb_geometry_t                                       geometry_i,
    input logic                                                skip_pause_i,
    input mem_id_t                                             mem_i,
    input logic                                                abort_i
);

  logic     accept;
  logic     open_q;
  logic     reported_q;
  bank_id_t bank_q;
  logic     duplicate;
  logic     bad_count;

  assign accept = rst_ni && start_i && !busy_i && !(WrapperPort && abort_i);

  // own copy of the test state
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (WrapperPort && abort_i)) begin
      open_q <= 1'b0;
      reported_q <= 1'b0;
      bank_q <= '0;
    end else begin
      if (accept) begin
        open_q <= 1'b1;
        reported_q <= 1'b0;
        bank_q <= bank_i;
      end else begin
        if (done_i) begin
          open_q <= 1'b0;
        end
        if (err_valid_i) begin
          reported_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned first = 0; first < MaxFails; first++) begin
      for (int unsigned second = first + 1; second < MaxFails; second++) begin
        if (second < fail_count_i && fail_word_i[first] == fail_word_i[second]) begin
          duplicate = 1'b1;
        end
      end
    end
    bad_count = 1'b0;
    for (int unsigned index = 0; index < MaxElements; index++) begin
      if (index <= last_i && !program_i[index][ElemPauseBit] &&
          (program_i[index][ElemOpCountLsb+:3] == '0 || program_i[index][ElemOpCountLsb+:3] > 3'(MaxOps))) begin
        bad_count = 1'b1;
      end
    end
  end

  // bank port
  a_request_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_en_i || wr_en_i) |-> busy_i);
  a_read_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> rd_bank_i == bank_q);
  a_write_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> wr_bank_i == bank_q);
  a_same_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_en_i && wr_en_i && rd_addr_i == wr_addr_i));

  // test handshake
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> open_q && busy_i);
  a_busy_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> busy_i);
  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_i |-> $stable(
      pass_i
  ) && $stable(
      fail_count_i
  ) && $stable(
      fail_overflow_i
  ) && $stable(
      fail_word_i
  ) && $stable(
      fail_rows_i
  ));
  a_fail_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate);
  a_fail_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_count_i <= FailCountWidth'(MaxFails) && (!fail_overflow_i || fail_count_i == FailCountWidth'(MaxFails)));
  a_pass_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i |-> pass_i == (fail_count_i == '0 && !fail_overflow_i && fail_rows_i == '0));

  // error report
  a_report_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_i |-> busy_i);
  a_report_on_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i && !pass_i |-> reported_q);

  // programs with op counts of 0 or 7 are refused by the register block
  a_program_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && !boot_i && !wake_i |-> !bad_count);

  if (!WrapperPort) begin : g_bank
    // a wake check takes its 1,024 reads, the read latency and a few cycles of issue and drain
    localparam int unsigned WakeCyclesMax = BankWords + 16;
    localparam int unsigned WakeCountWidth = $clog2(WakeCyclesMax + 2);

    logic                           wake_q;
    logic      [   BankAddrWidth:0] wake_next_q;
    logic      [WakeCountWidth-1:0] wake_cycles_q;
    logic                           boot_q;
    phys_row_t                      rows_q;
    row_set_t                       skip_q;
    logic                           read_skipped;
    logic                           write_skipped;
    logic                           rows_missing;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        boot_q <= 1'b0;
        rows_q <= '0;
        skip_q <= '0;
        wake_q <= 1'b0;
        wake_next_q <= '0;
        wake_cycles_q <= '0;
      end else if (accept) begin
        boot_q <= boot_i;
        rows_q <= spare_rows_i ? phys_row_t'(PhysRows) : phys_row_t'(LogicalRows);
        skip_q <= spare_rows_i ? row_set_t'({skip_rows_i, LogicalRows'(0)}) : '0;
        wake_q <= wake_i;
        wake_next_q <= '0;
        wake_cycles_q <= '0;
      end else begin
        if (done_i) begin
          wake_q <= 1'b0;
        end
        if (wake_q && rd_en_i) begin
          wake_next_q <= wake_next_q + 1'b1;
        end
        if (wake_q && !done_i) begin
          wake_cycles_q <= wake_cycles_q + 1'b1;
        end
      end
    end

    // skipped spare test rows by full row compare
    always_comb begin
      phys_row_t read_row;
      phys_row_t write_row;
      read_row = rd_addr_i[PhysAddrWidth-1:ColumnWidth];
      write_row = wr_addr_i[PhysAddrWidth-1:ColumnWidth];
      read_skipped = (read_row < phys_row_t'(PhysRows)) && skip_q[read_row];
      write_skipped = (write_row < phys_row_t'(PhysRows)) && skip_q[write_row];
    end

    // every logged word lies in a failing row
    always_comb begin
      rows_missing = 1'b0;
      for (int unsigned index = 0; index < MaxFails; index++) begin
        if (index < fail_count_i &&
            !fail_rows_i[phys_row_t'(fail_word_i[index][BankAddrWidth-1:ColumnWidth])]) begin
          rows_missing = 1'b1;
        end
      end
    end

    a_read_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> ##BankReadLatency rd_valid_i);
    a_read_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_en_i |-> rd_addr_i[PhysAddrWidth-1:ColumnWidth] < rows_q);
    a_write_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_en_i |-> wr_addr_i[PhysAddrWidth-1:ColumnWidth] < rows_q);
    a_read_skipped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> !read_skipped);
    a_write_skipped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> !write_skipped);
    // a port narrower than PhysAddrWidth would fold the spare rows onto rows 0 and 1
    a_port_width :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (rd_en_i || wr_en_i) |-> rd_addr_i == request_addr_i && wr_addr_i == request_addr_i);
    a_rows_cover_log :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rows_missing);
    a_rows_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (fail_rows_i >> rows_q) == '0);
    a_report_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_i |-> err_mem_i == mem_id_t'(bank_q));
    a_report_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_i |-> !reported_q);

    // wake check: a read-only pass of the logical words in increasing order, within its time
    a_wake_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept && wake_i |-> !boot_i && !spare_rows_i);
    a_wake_no_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q && wake_q |-> !wr_en_i);
    a_wake_no_pause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q && wake_q |-> !pausing_i);
    a_wake_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q && wake_q && rd_en_i |-> rd_addr_i == AddrWidth'(wake_next_q));
    a_wake_all_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q && wake_q && done_i && pass_i |-> wake_next_q == (BankAddrWidth + 1)'(BankWords));
    a_wake_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q && wake_q |-> wake_cycles_q <= WakeCountWidth'(WakeCyclesMax));

    // boot test
    a_boot_no_pause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q && boot_q |-> !pausing_i);

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wrapper;
    assign unused_wrapper = ^{wr_data_i, geometry_i, skip_pause_i, mem_i, abort_i, err_addr_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_wrapper
    // engine's read queue, as sized in the engine
    localparam int unsigned QueueDepth = 2 * MtbRoundTripMax + 2;
    localparam int unsigned CountWidth = $clog2(QueueDepth + 2);
    localparam int unsigned FailIndexWidth = $clog2(MaxFails);

    logic    [    CountWidth-1:0] outstanding_q;
    logic    [     AddrWidth-1:0] last_word_q;
    logic    [     DataWidth-1:0] data_mask_q;
    logic                         skip_pause_q;
    mem_id_t                      mem_q;
    logic                         consume;
    logic    [FailCountWidth-1:0] reports_q;

    assign consume = rd_valid_i && outstanding_q != '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || abort_i || accept) begin
        reports_q <= '0;
      end else if (err_valid_i) begin
        reports_q <= reports_q + 1'b1;
      end
    end

    // reads issued and not yet returned, from the port alone; an abort leaves the ones in flight
    // to the controller
    always_ff @(posedge clk_i) begin
      if (!rst_ni || abort_i || accept) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + CountWidth'(rd_en_i) - CountWidth'(consume);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        last_word_q <= '0;
        data_mask_q <= '0;
        skip_pause_q <= 1'b0;
        mem_q <= '0;
      end else if (accept) begin
        for (int unsigned index = 0; index < AddrWidth; index++) begin
          last_word_q[index] <= index < int'(geometry_i.words_log2);
        end
        for (int unsigned index = 0; index < DataWidth; index++) begin
          data_mask_q[index] <= index <= int'(geometry_i.width);
        end
        skip_pause_q <= skip_pause_i;
        mem_q <= mem_i;
      end
    end

    // one operation per cycle on the test port, never a read and a write together
    a_one_operation :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_en_i && wr_en_i));
    a_read_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> rd_addr_i <= last_word_q);
    a_write_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> wr_addr_i <= last_word_q);
    a_write_masked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> (wr_data_i & ~data_mask_q) == '0);

    // in-order responses: every return is taken by an outstanding read, the queue never holds more
    // than it can, and the test ends only with every response consumed
    a_no_stray_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i) rd_valid_i |-> outstanding_q != '0);
    a_queue_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= CountWidth'(QueueDepth));
    a_done_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> outstanding_q == '0 && !rd_en_i);

    a_no_rows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fail_rows_i == '0);
    a_no_pause_skipped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q && skip_pause_q |-> !pausing_i);
    a_report_wrapper :
    assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_i |-> err_mem_i == mem_q);

    // one report per logged word, in log order, and every logged word reported by the done
    a_report_log_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_i |-> reports_q < fail_count_i &&
        err_addr_i == ref_addr_t'(fail_word_i[reports_q[FailIndexWidth-1:0]]));
    a_report_whole_log :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> reports_q == fail_count_i);

    // abort: idle at once, with no done and no report after it
    a_abort_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        abort_i |=> !busy_i && !done_i && !err_valid_i && !rd_en_i && !wr_en_i);

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_bank;
    assign unused_bank = ^{spare_rows_i, skip_rows_i, request_addr_i, geometry_i.row_log2};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule

bind pcs_march pcs_march_checker #(
    .WrapperPort(WrapperPort),
    .AddrWidth  (AddrWidth),
    .DataWidth  (DataWidth)
) u_pcs_march_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(test.start),
    .bank_i(test.bank),
    .boot_i(test.boot),
    .spare_rows_i(test.spare_rows),
    .skip_rows_i(test.skip_rows),
    .wake_i(test.wake),
    .busy_i(test.busy),
    .done_i(test.done),
    .pass_i(test.pass),
    .fail_count_i(test.fail_count),
    .fail_overflow_i(test.fail_overflow),
    .fail_word_i(test.fail_word),
    .fail_rows_i(test.fail_rows),
    .rd_en_i(bank.rd_en),
    .rd_bank_i(bank.rd_bank),
    .rd_addr_i(bank.rd_addr),
    .wr_en_i(bank.wr_en),
    .wr_bank_i(bank.wr_bank),
    .wr_addr_i(bank.wr_addr),
    .wr_data_i(bank.wr_data),
    .rd_valid_i(bank.rd_valid),
    .err_valid_i(err.valid),
    .err_mem_i(err.mem),
    .err_addr_i(err.addr),
    .program_i(cfg.march_program),
    .last_i(cfg.march_last),
    .pausing_i(current_valid_q && current_q.pause),
    .request_addr_i(request_addr_q),
    .geometry_i(geometry_i),
    .skip_pause_i(skip_pause_i),
    .mem_i(mem_i),
    .abort_i(abort_i)
);
