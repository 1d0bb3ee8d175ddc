// sleep and wake timeouts: a late rise on a ready spare, then a late fall on the last spare
localparam int PwrTimeoutTest = 300;
localparam int PwrTimeoutLate = 200;
localparam int PwrTimeoutFloor = 4;

// the pin handshakes since from, both edges
function automatic int pwr_handshakes_since(longint from, bit value);
  return pwr_request_edges(value, from, cycle);
endfunction

task automatic test_pwr_timeout();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  int unsigned data;
  int victim;
  int last;
  longint at;
  longint since;
  longint landed;
  longint latency;
  longint deadline;
  bit seen;

  // answers within nine cycles meet a timeout of 4, which acts as 16
  pwr_boot();
  power_latency(EveryBank, 6, 9);
  pwr_configure(ctrl, PwrPaceUnits, PwrTimeoutFloor, PwrSlot);
  pwr_wait_tests(2, 400_000);
  deadline = cycle + 100_000;
  while ((pwr_handshakes_since(power.stats_from, 1'b1) < 2 ||
          pwr_handshakes_since(power.stats_from, 1'b0) < 2) && cycle < deadline) begin
    wait_cycles(500);
  end
  $display("pwr_timeout: %0d gatings and %0d wakes answered in 6 to 9 cycles with PWR_TIMEOUT %0d",
           pwr_handshakes_since(power.stats_from, 1'b1), pwr_handshakes_since(power.stats_from, 1'b0),
           PwrTimeoutFloor);
  if (pwr_handshakes_since(power.stats_from, 1'b0) < 2) begin
    tb_error("too few handshakes to judge the timeout floor");
  end
  pwr_check_counts("pwr_timeout floor", 0, 0);
  pwr_check_alarms("pwr_timeout floor", 0);

  // a timeout of 300 cycles, and answers well inside it once it is in force
  pwr_commit_live(ctrl, PwrPaceUnits, PwrTimeoutTest, landed);
  power_latency(EveryBank, 4, 150);
  wait_cycles(200);
  clear_alarms();

  // sleep timeout: the next gating is answered 200 cycles after its timeout
  power_answer_after(EveryBank, EdgeRise, PwrTimeoutTest + PwrTimeoutLate);
  wait_any_request(1'b1, cycle, 80_000, victim, at);
  for (int bank = 0; bank < NumBanks; bank++) begin
    power.next_latency[bank][EdgeRise] = -1;
  end
  if (victim < 0) begin
    tb_error("no spare was gated");
    return;
  end
  $display("pwr_timeout: bank %0d gated at %0d, answered at %0d, timeout at %0d", victim, at,
           at + PwrTimeoutTest + PwrTimeoutLate, at + PwrTimeoutTest);
  expect_power_retire(victim, PowerErrTimeoutEnter);
  safety.alarm_latency(at + PwrTimeoutTest, "power timeout of a rising request", latency);
  wait_role(victim, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its sleep timeout", victim));
  end
  expect_power_state(victim, PowerEntering, 1'b1, "pwr_timeout after the sleep timeout");
  pwr_check_alarms("pwr_timeout after the sleep timeout",
                   alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE"));

  // the late answer moves the state on and is no error of its own; the request stays high
  wait_pin_ack(victim, 1'b1, PwrTimeoutLate + 100, since);
  wait_cycles(50);
  expect_power_state(victim, PowerOff, 1'b1, "pwr_timeout after the late answer");
  if (!pin_request(victim)) begin
    tb_error($sformatf("request of bank %0d fell after its power error", victim));
  end
  pwr_check_counts("pwr_timeout after the sleep timeout", 0, 1);
  expect_rotation_goes_on(3, 80_000, "pwr_timeout with one spare");

  // wake timeout of the last spare: its acknowledge falls 200 cycles after the timeout
  clear_alarms();
  wait_retained_spare(victim, 200_000, last, since);
  if (last < 0) begin
    tb_error("the last spare was never retained");
    return;
  end
  power_answer_after(last, EdgeFall, PwrTimeoutTest + PwrTimeoutLate);
  wait_pin_request(last, 1'b0, 200_000, at);
  if (at < 0) begin
    tb_error($sformatf("retained spare %0d never woken", last));
    return;
  end
  $display("pwr_timeout: last spare %0d retained from %0d, woken at %0d", last, since, at);
  expect_power_retire(last, PowerErrTimeoutLeave);
  expect_no_spare_report();
  safety.alarm_latency(at + PwrTimeoutTest, "power timeout of a falling request", latency);
  wait_role(last, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its wake timeout", last));
  end
  expect_power_state(last, PowerLeaving, 1'b1, "pwr_timeout after the wake timeout");
  wait_pin_ack(last, 1'b0, PwrTimeoutLate + 100, since);
  wait_cycles(50);
  expect_power_state(last, PowerOn, 1'b1, "pwr_timeout after the late fall");
  if (pin_request(last)) begin
    tb_error($sformatf("request of bank %0d rose again after its power error", last));
  end
  pwr_check_alarms("pwr_timeout after the wake timeout",
                   alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE") |
                   alarm_bit("PCS_ALARM_NO_SPARE"));
  expect_no_spare("pwr_timeout");
  pwr_check_counts("pwr_timeout", 0, 2);
  pwr_finish("pwr_timeout", 32'h107f);
endtask

// an acknowledge that never comes: the wake of the chosen spare, then the gating of the last one
task automatic test_pwr_no_ack();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  rot_status_t rot;
  int silent_bank;
  int replacement;
  int armed;
  int last;
  longint at;
  longint since;
  longint latency;
  longint deadline;
  bit seen;

  pwr_boot();
  pwr_configure(ctrl, PwrPaceUnits, PwrTimeoutTest, PwrSlot);
  pwr_wait_tests(2, 400_000);
  clear_alarms();

  // a retained spare whose wake is never answered
  wait_retained_spare(-1, 100_000, silent_bank, since);
  if (silent_bank < 0) begin
    tb_error("no spare was retained");
    return;
  end
  power_silent(silent_bank, EdgeFall, 1'b1);
  wait_pin_request(silent_bank, 1'b0, 100_000, at);
  if (at < 0) begin
    tb_error($sformatf("retained spare %0d never woken", silent_bank));
    return;
  end
  read_rot_status(rot);
  armed = rot.armed ? rot.armed_bank : -1;
  $display("pwr_no_ack: spare %0d woken at %0d for bank %0d, ROT_STATUS chooses %0d (%0d)",
           silent_bank, at, armed, rot.chosen_bank, rot.chosen);
  if (!rot.chosen || rot.chosen_bank != silent_bank || !rot.armed) begin
    tb_error($sformatf("spare %0d woken while ROT_STATUS shows armed %0d chosen %0d bank %0d",
                       silent_bank, rot.armed, rot.chosen, rot.chosen_bank));
  end
  expect_power_retire(silent_bank, PowerErrTimeoutLeave);
  safety.alarm_latency(at + PwrTimeoutTest, "power timeout of an unanswered wake", latency);
  wait_role(silent_bank, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its wake was not answered", silent_bank));
  end
  expect_power_state(silent_bank, PowerLeaving, 1'b1, "pwr_no_ack after the wake timeout");

  // the other spare is chosen in its place and takes the armed bank's role
  deadline = cycle + 40_000;
  replacement = -1;
  do begin
    read_rot_status(rot);
    if (rot.chosen && rot.chosen_bank != silent_bank) begin
      replacement = rot.chosen_bank;
    end
  end while (replacement < 0 && rot.armed && cycle < deadline);
  $display("pwr_no_ack: spare %0d chosen in its place by %0d", replacement, cycle);
  if (armed >= 0) begin
    int now_role;
    int now_owner;
    wait_role(armed, PwrRoleTesting, 60_000, seen);
    if (!seen) begin
      tb_error($sformatf("armed bank %0d never left service", armed));
    end else if (replacement >= 0) begin
      bank_role(replacement, now_role, now_owner);
      if (now_role > PwrRoleReadout) begin
        tb_error($sformatf("bank %0d left service, spare %0d did not take its place (role %0d)",
                           armed, replacement, now_role));
      end
    end
  end
  if (replacement < 0) begin
    tb_error("no spare chosen in place of the one lost");
  end
  expect_rotation_goes_on(3, 80_000, "pwr_no_ack with one spare");

  // the gating of the last spare is never answered
  clear_alarms();
  power_silent(EveryBank, EdgeRise, 1'b1);
  wait_any_request(1'b1, cycle, 200_000, last, at);
  if (last < 0) begin
    tb_error("the last spare was never gated");
    return;
  end
  $display("pwr_no_ack: last spare %0d gated at %0d", last, at);
  expect_power_retire(last, PowerErrTimeoutEnter);
  expect_no_spare_report();
  safety.alarm_latency(at + PwrTimeoutTest, "power timeout of an unanswered gating", latency);
  wait_role(last, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its gating was not answered", last));
  end
  wait_cycles(2000);
  expect_power_state(last, PowerEntering, 1'b1, "pwr_no_ack after the sleep timeout");
  if (!pin_request(last)) begin
    tb_error($sformatf("request of bank %0d fell after its power error", last));
  end
  pwr_check_alarms("pwr_no_ack", alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE") |
                   alarm_bit("PCS_ALARM_NO_SPARE"));
  expect_no_spare("pwr_no_ack");
  pwr_check_counts("pwr_no_ack", 0, 2);
  pwr_finish("pwr_no_ack", 32'h107f);
endtask
