// a bank that enters testing for a march test, not for a wake check
task automatic pwr_find_test(input int skip[$], input longint limit, output int bank,
                             output longint seen);
  longint deadline = cycle + limit;
  bank = -1;
  seen = -1;
  while (bank < 0 && cycle < deadline) begin
    for (int index = 0; index < NumBanks && bank < 0; index++) begin
      int unsigned data;
      bank_power_t value;
      if (index inside {skip}) begin
        continue;
      end
      rd(bank_state_reg(index), data);
      if (bank_role_of(data) == PwrRoleTesting) begin
        read_bank_power(index, value);
        if (!value.waking) begin
          bank = index;
          seen = apb.last_done;
        end
      end
    end
    if (bank < 0) begin
      wait_cycles(16);
    end
  end
endtask

// the next bank to enter testing fails its test on seventeen words, which overflow the fail log,
// so it is retired
task automatic pwr_fail_next_test(input int fault_addr, input int fault_bit, output int victim);
  int skip[$];
  longint seen;
  int words[$];
  int bits[$];
  int first_fail;
  bit retired;
  testing_banks(skip);
  pwr_find_test(skip, 200_000, victim, seen);
  if (victim < 0) begin
    tb_error("no bank entered testing");
    return;
  end
  consecutive_words(fault_addr, 17, fault_bit, words, bits);
  predict_failure(victim, words, bits, 1'b1, first_fail);
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), victim, first_fail, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), victim, 0, -1);
  $display("bank %0d in testing at %0d with 17 stuck words from %0d, first failure expected at %0d",
           victim, seen, fault_addr, first_fail);
  wait_role(victim, PwrRoleRetired, 40_000, retired);
  if (!retired) begin
    tb_error($sformatf("bank %0d with 17 failing words was not retired", victim));
  end
endtask

// a spurious fall of the acknowledge of a retained spare: the cycle of the pin change
task automatic pwr_spurious_fall(input int bank, output longint at);
  longint previous = power.last_ack_edge[bank];
  power_spurious_at(bank, cycle + 1, -1);
  at = -1;
  for (int wait_count = 0; wait_count < 100 && at < 0; wait_count++) begin
    wait_cycles(1);
    if (!pin_ack(bank) && power.last_ack_edge[bank] != previous) begin
      at = power.last_ack_edge[bank];
    end
  end
  if (at < 0) begin
    tb_error($sformatf("the acknowledge of bank %0d did not fall", bank));
  end
endtask

// the last spare lost to a power error: the first spare retired by its test, the last one by a
// spurious fall of its acknowledge in retention
task automatic test_pwr_last_spare();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  int unsigned errors_now;
  int unsigned data;
  int first;
  int last;
  longint at;
  longint since;
  longint latency;
  bit seen;

  pwr_boot();
  pwr_configure(ctrl, PwrPaceUnits, PwrTimeoutTest, PwrSlot);
  pwr_wait_tests(2, 400_000);
  clear_alarms();

  // a march failure retires the first spare, which is then switched off
  pwr_fail_next_test(1000, 5, first);
  if (first < 0) begin
    return;
  end
  wait_pin_request(first, 1'b1, 200, at);
  if (at < 0 || bank_pwr_ret[first] !== 1'b0) begin
    tb_error($sformatf("retired bank %0d not switched off (request %b mode %b)", first,
                       bank_pwr_req[first], bank_pwr_ret[first]));
  end
  expect_rotation_goes_on(2, 80_000, "pwr_last_spare with one spare");
  clear_alarms();

  // the acknowledge of the last spare falls while it is retained
  wait_retained_spare(first, 200_000, last, since);
  if (last < 0) begin
    tb_error("the last spare was never retained");
    return;
  end
  expect_power_retire(last, PowerErrFallOff);
  expect_no_spare_report();
  pwr_spurious_fall(last, at);
  $display("pwr_last_spare: last spare %0d retained from %0d, acknowledge fell at %0d", last,
           since, at);
  safety.alarm_latency(at + 2, "synchronized acknowledge fall in retention", latency);
  wait_role(last, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its acknowledge fell", last));
  end
  expect_power_state(last, PowerEntering, 1'b1, "pwr_last_spare after the spurious fall");

  // no timeout follows, because the timeout counts from request edges only
  wait_cycles(PwrTimeoutTest + 200);
  rd(PwrErrorsOffset, errors_now);
  if (errors_now != 1) begin
    tb_error($sformatf("PWR_ERRORS %0d after one spurious fall", errors_now));
  end
  if (!pin_request(last)) begin
    tb_error($sformatf("request of bank %0d fell after its power error", last));
  end
  pwr_check_alarms("pwr_last_spare", alarm_bit("PCS_ALARM_POWER") |
                   alarm_bit("PCS_ALARM_RETIRE") | alarm_bit("PCS_ALARM_NO_SPARE"));
  expect_no_spare("pwr_last_spare");
  pwr_check_counts("pwr_last_spare", 0, 1);
  pwr_finish("pwr_last_spare", 32'h107f);
endtask
