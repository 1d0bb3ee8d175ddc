// protocol errors of the memory test bus, deadlines, mode changes under test, and the drain window
// after a withdrawal and after a reset of the block (WR-4)

// one protocol error case: runs until the model has seen the error, then checks its reason, the
// alarm from the cycle of its detection, and the logger
task automatic wrap_expect_error(input int wrapper, input int reason, input string what,
                                 input longint errors_before, input longint limit = 60_000);
  longint deadline = cycle + limit;
  while (pcs_wrap_value(
      wrapper, WrapProtocolMin
  ) == errors_before && cycle < deadline) begin
    wait_cycles(16);
    pcs_wrap_advance(cycle);
  end
  if (pcs_wrap_value(wrapper, WrapProtocolMin) == errors_before) begin
    tb_error($sformatf("%s: no protocol error after %0d cycles", what, limit));
    return;
  end
  if (pcs_wrap_value(wrapper, WrapLastReason) != reason) begin
    tb_error($sformatf(
             "%s: the model saw reason %0d, not %0d",
             what,
             pcs_wrap_value(
                 wrapper, WrapLastReason
             ),
             reason
             ));
  end
  wrap_alarm(pcs_wrap_value(wrapper, WrapLastErrorCycle), what);
endtask

task automatic test_wrap_protocol();
  longint rises;
  longint count_before;
  int unsigned status;
  wrap_begin();
  wrap_short_march(0, 1);
  // the third protocol error reaches the threshold of class 14
  wr(hdr("PCS_ERR_THRESH_BASE") + 4 * hdr("PCS_CLASS_WRAP_PROTOCOL"), 3);

  // reason 1: the descriptor answer never arrives
  wrap_clear_alarms();
  count_before = pcs_wrap_value(3, WrapProtocolMin);
  wrap_bus.drop_response[3] = 1'b1;
  wrap_mode(3, WrapModeMarch);
  wrap_commit();
  wrap_expect_error(3, pcs_wrap_pkg_reason("TIMEOUT"), "wrapper 3 answer timeout", count_before);
  wrap_all_off();
  wrap_wait_idle();
  wrap_check_logger("answer timeout");

  // reason 2: an answer that nobody asked for
  wrap_clear_alarms();
  count_before = pcs_wrap_value(1, WrapProtocolMin);
  @(negedge clk);
  wrap_bus.inject_rvalid[1] = 1'b1;
  @(negedge clk);
  wrap_bus.inject_rvalid[1] = 1'b0;
  wrap_expect_error(1, pcs_wrap_pkg_reason("STRAY"), "wrapper 1 stray answer", count_before);
  wrap_check_logger("stray answer");

  rd(hdr("PCS_IRQ_STATUS_OFFSET"), status);
  if (status[hdr(
          "PCS_IRQ_THRESHOLD"
      )] || pcs_wrap_class(
          hdr("PCS_CLASS_WRAP_PROTOCOL"), 1
      ) >= 3) begin
    tb_error($sformatf(
             "threshold interrupt %0b after %0d protocol errors, threshold 3",
             status[hdr(
                 "PCS_IRQ_THRESHOLD"
             )],
             pcs_wrap_class(
                 hdr("PCS_CLASS_WRAP_PROTOCOL"), 1
             )
             ));
  end

  // reason 3: a descriptor that differs from the block's parameters
  wrap_clear_alarms();
  count_before = pcs_wrap_value(0, WrapProtocolMin);
  wrap_bus.corrupt_descriptor[0] = 1'b1;
  wrap_mode(0, WrapModeMarch);
  wrap_commit();
  wrap_expect_error(0, pcs_wrap_pkg_reason("DESCRIPTOR"), "wrapper 0 descriptor", count_before);
  wait_cycles(8);
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), status);
  if (!status[hdr("PCS_IRQ_THRESHOLD")]) begin
    tb_error($sformatf(
             "no threshold interrupt after %0d protocol errors, threshold 3",
             pcs_wrap_class(
                 hdr("PCS_CLASS_WRAP_PROTOCOL"), 0
             )
             ));
  end
  wrap_all_off();
  wrap_wait_idle();
  wrap_check_logger("descriptor");

  // reason 4: the user drops its acknowledge during the test
  wrap_clear_alarms();
  count_before = pcs_wrap_value(3, WrapProtocolMin);
  wrap_drop(3, 40, 100);
  wrap_mode(3, WrapModeMarch);
  wrap_commit();
  wrap_expect_error(3, pcs_wrap_pkg_reason("ACK_EARLY"), "wrapper 3 acknowledge early",
                    count_before);
  wrap_all_off();
  wrap_wait_idle();
  wrap_drop(3, 0, 0);
  wrap_check_logger("acknowledge early");

  // reason 5: the acknowledge stays high after the release
  wrap_clear_alarms();
  count_before = pcs_wrap_value(1, WrapProtocolMin);
  rises = wrap_bus.own_rises[1];
  wrap_mode(1, WrapModeMarch);
  wrap_commit();
  while (wrap_bus.own_rises[1] == rises) begin
    @(posedge clk);
  end
  while (wrap_bus.mtb_ack[1] !== 1'b1) begin
    @(posedge clk);
  end
  @(negedge clk);
  wrap_bus.ack_hold[1] = 1'b1;
  wrap_expect_error(1, pcs_wrap_pkg_reason("ACK_LATE"), "wrapper 1 acknowledge late", count_before);
  wrap_mode(1, WrapModeOff);
  wrap_commit();
  wait_cycles(200);
  wrap_bus.ack_hold[1] = 1'b0;
  wrap_wait_idle();
  wrap_check_logger("acknowledge late");

  // reason 6: a user access while owned, which is not performed
  wrap_clear_alarms();
  count_before = pcs_wrap_value(2, WrapProtocolMin);
  wrap_owned_access(2, 60);
  wrap_mode(2, WrapModeMarch);
  wrap_commit();
  wrap_expect_error(2, pcs_wrap_pkg_reason("OWNED_ACCESS"), "wrapper 2 access while owned",
                    count_before);
  wrap_all_off();
  wrap_wait_idle();
  wrap_owned_access(2, 0);
  wrap_check_logger("access while owned");
  if (wrap_user_stat(2, UserOwnedAccesses) == 0) begin
    tb_error("wrapper 2: the user made no access while owned");
  end

  // each error shows its reason in the status
  rd(wrap_reg("STATUS", 2), status);
  if (get_field(status, "PCS_WRAP_STATUS_LAST_ERROR") != pcs_wrap_pkg_reason("OWNED_ACCESS")) begin
    tb_error(
        $sformatf(
        "WRAP_STATUS[2] last_error %0d, 6 expected", get_field(status, "PCS_WRAP_STATUS_LAST_ERROR")
        ));
  end
  wrap_end("wrap_protocol");
endtask

function automatic int pcs_wrap_pkg_reason(string name);
  return hdr({"PCS_WRAP_ERR_", name});
endfunction

// a user that never grants until the overdue alarm; a mode change committed under test
task automatic test_wrap_overdue();
  longint restart;
  longint seen;
  longint rises;
  longint tests_before;
  int unsigned status;
  wrap_begin();
  wrap_short_march(20_000, 1);

  // wrapper 3 never acknowledges: grant timeouts are counted, the deadline of 8 units passes
  wrap_clear_alarms();
  wrap_refuse(3, 0, 1'b1);
  wr(hdr("PCS_WRAP_GRANT_TIMEOUT_OFFSET"), 300);
  wrap_mode(3, WrapModeMarch, 1'b1, 8);
  wrap_commit();
  restart = pcs_wrap_value(3, WrapOverdueDue) - 8 * 1024;
  wait_until(restart + 8 * 1024 + 200);
  pcs_wrap_advance(cycle);
  seen = safety.fault_from(restart);
  $display("wrap_overdue: deadline restarted at %0d, fault_o at %0d, %0d grant timeouts", restart,
           seen, pcs_wrap_value(3, WrapGrantTimeouts));
  if (seen < 0 || seen < restart + 7 * 1024 || seen > restart + 8 * 1024 + WrapAlarmLimit) begin
    tb_error($sformatf(
             "overdue alarm at %0d, expected from %0d to %0d",
             seen,
             restart + 7 * 1024,
             restart + 8 * 1024 + WrapAlarmLimit
             ));
  end
  rd(wrap_reg("STATUS", 3), status);
  if (!get_field(status, "PCS_WRAP_STATUS_OVERDUE")) begin
    tb_error("WRAP_STATUS[3] not overdue");
  end
  if (pcs_wrap_value(3, WrapGrantTimeouts) < 10) begin
    tb_error($sformatf("only %0d grant timeouts of wrapper 3", pcs_wrap_value(3, WrapGrantTimeouts)
             ));
  end
  wrap_check_logger("overdue");
  wrap_mode(3, WrapModeOff);
  wrap_commit();
  wrap_refuse(3, 0, 1'b0);
  wrap_wait_idle();

  // a mode change committed while wrapper 1 is under test: the grant ends as it started
  rises = wrap_bus.own_rises[1];
  tests_before = pcs_wrap_value(1, WrapTests);
  wrap_mode(1, WrapModeMarch, 1'b0);
  wrap_commit();
  while (wrap_bus.own_rises[1] == rises) begin
    @(posedge clk);
  end
  wait_cycles(2000);
  wrap_mode(1, WrapModeTransparent);
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wrap_wait_done(1, int'(tests_before) + 2, 200_000);
  rd(wrap_reg("ACTIVE", 1), status);
  if (get_field(status, "PCS_WRAP_ACTIVE_MODE") != WrapModeTransparent) begin
    tb_error($sformatf("WRAP_ACTIVE[1] 0x%08x after the change to transparent", status));
  end
  if (pcs_wrap_value(1, WrapTests) != tests_before + 1 || pcs_wrap_value(1, WrapSegments) < 1) begin
    tb_error($sformatf(
             "wrapper 1: model counts %0d march tests and %0d segments after the change",
             pcs_wrap_value(
                 1, WrapTests
             ) - tests_before,
             pcs_wrap_value(
                 1, WrapSegments
             )
             ));
  end
  wrap_all_off();
  wrap_wait_idle();
  wrap_end("wrap_overdue");
endtask

// WR-4: a withdrawal racing a late acknowledge, and a block reset with reads in flight
task automatic test_wrap_drain();
  longint rises;
  longint falls;
  int delay;
  int timeouts_before;
  int unsigned count;
  wrap_begin();
  wrap_short_march(0, 1);

  // the acknowledge reaches the block around the grant timeout, so the withdrawal and the
  // acknowledge meet in every order
  wr(hdr("PCS_WRAP_GRANT_TIMEOUT_OFFSET"), 64);
  wrap_mode(3, WrapModeMarch);
  wrap_commit();
  for (delay = 30; delay <= 62; delay += 2) begin
    wrap_grant_delay(3, delay, delay);
    falls = wrap_bus.own_falls[3];
    while (wrap_bus.own_falls[3] < falls + 2) begin
      @(posedge clk);
    end
  end
  wrap_all_off();
  wrap_wait_idle();
  $display(
      "wrap_drain: %0d grants, %0d withdrawals of wrapper 3 with acknowledges around the timeout",
      pcs_wrap_value(3, WrapGrants), pcs_wrap_value(3, WrapGrantTimeouts));
  if (pcs_wrap_value(3, WrapGrantTimeouts) == 0 || pcs_wrap_value(3, WrapTests) == 0) begin
    tb_error("the acknowledge delays did not meet the timeout from both sides");
  end
  wrap_check_logger("withdrawals");

  // a block reset in the middle of a march of wrapper 2, with reads in the stages
  wr(hdr("PCS_WRAP_GRANT_TIMEOUT_OFFSET"), 1024);
  wrap_grant_delay(2, 1, 10);
  rises = wrap_bus.own_rises[2];
  wrap_mode(2, WrapModeMarch);
  wrap_commit();
  while (wrap_bus.own_rises[2] == rises) begin
    @(posedge clk);
  end
  wait_cycles(3000);
  wrap_read_word(2, 5);
  apply_reset(3);
  // accesses in the first cycle after the reset ends: a user read of a wrapper that is not under
  // test, and a register read
  wrap_read_word(0, 3);
  rd(hdr("PCS_WRAP_INFO_OFFSET"), count);
  if (get_field(count, "PCS_WRAP_INFO_WRAPPERS") != WrapBuffers) begin
    tb_error($sformatf("WRAP_INFO 0x%08x in the first cycle after the block reset", count));
  end
  wrap_read_word(2, 7);
  wrap_write_word(2, 9, 64'h5a5a);
  wrap_read_word(2, 9);
  wait_init();
  wrap_wait_directed(2);
  if (wrap_bus.user0.last_directed_issue != release_cycle + 1) begin
    tb_error($sformatf(
             "wrapper 0: read issued in cycle %0d after the block reset, first cycle out of reset %0d",
             wrap_bus.user0.last_directed_issue,
             release_cycle
             ));
  end
  begin
    logic [63:0] data;
    bit error;
    void'(wrap_read_result(2, data, error));
    void'(wrap_read_result(2, data, error));
    void'(wrap_read_result(2, data, error));
    if (data != 64'h5a5a || error) begin
      tb_error($sformatf(
               "wrapper 2: word 9 reads 0x%0x error %0b after the block reset", data, error));
    end
  end
  rd(err_count_reg(hdr("PCS_CLASS_WRAP_PROTOCOL")), count);
  if (count != 0) begin
    tb_error($sformatf("%0d protocol errors logged after a block reset with reads in flight", count
             ));
  end
  wrap_end("wrap_drain");
endtask
