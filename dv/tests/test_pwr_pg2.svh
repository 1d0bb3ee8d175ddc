// spurious fall of the acknowledge of a retained spare while another spare is left: retired at
// once with an alarm, and the other spare is woken for the next arming
task automatic test_pwr_pg2_fall();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  int unsigned errors_now;
  int victim;
  int woken;
  longint at;
  longint wake;
  longint since;
  longint latency;
  bit seen;

  pwr_boot();
  pwr_configure(ctrl, PwrPaceUnits, PwrTimeoutTest, PwrSlot);
  pwr_wait_tests(2, 400_000);
  expect_rotation_goes_on(2, 60_000, "pwr_pg2_fall before the error");
  clear_alarms();

  wait_retained_spare(-1, 100_000, victim, since);
  if (victim < 0) begin
    tb_error("no spare was retained");
    return;
  end
  expect_power_retire(victim, PowerErrFallOff);
  pwr_spurious_fall(victim, at);
  $display("pwr_pg2_fall: spare %0d retained from %0d, acknowledge fell at %0d", victim, since,
           at);
  safety.alarm_latency(at + 2, "synchronized acknowledge fall in retention", latency);
  wait_role(victim, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its acknowledge fell", victim));
  end
  expect_power_state(victim, PowerEntering, 1'b1, "pwr_pg2_fall after the spurious fall");
  pwr_check_alarms("pwr_pg2_fall", alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE"));

  // the next wake is of the other spare, and rotation goes on without the lost one
  wait_any_request(1'b0, at + 1, 100_000, woken, wake);
  $display("pwr_pg2_fall: bank %0d woken at %0d", woken, wake);
  if (woken < 0 || woken == victim) begin
    tb_error($sformatf("no other spare woken after bank %0d was lost (bank %0d)", victim, woken));
  end
  expect_rotation_goes_on(4, 100_000, "pwr_pg2_fall with one spare");
  rd(PwrErrorsOffset, errors_now);
  if (errors_now != 1 || !pin_request(victim)) begin
    tb_error($sformatf("PWR_ERRORS %0d, request of bank %0d %b after one spurious fall",
                       errors_now, victim, bank_pwr_req[victim]));
  end
  pwr_check_counts("pwr_pg2_fall", 0, 1);
  pwr_finish("pwr_pg2_fall", 32'h107f);
  pwr_check_no_loss("pwr_pg2_fall");
endtask
