// a failing wake check from cells that flip in retention: repaired from the CAM and retested, or
// retired when the failing words overflow the fail log; the next spare serves the arming

// flips of single cells in words of a retained spare, in the memory and the model
task automatic plant_retention_flips(input int bank, input int words[$], output int first_word);
  first_word = 1024;
  foreach (words[index]) begin
    longint mask = longint'(1) << ((7 * index + 3) % 55);
    power_retention_flip(bank, words[index], mask);
    if (words[index] < first_word) begin
      first_word = words[index];
    end
  end
endtask

// a retained spare with flips planted, woken when chosen; its check fails and the next spare is
// chosen in its place
task automatic wake_fail_case(input int words[$], input string what, output int bank,
                              output int next_spare);
  rot_status_t rot;
  longint since;
  longint wake;
  longint deadline;
  int first_word;
  int armed;

  next_spare = -1;
  wait_retained_spare(-1, 100_000, bank, since);
  if (bank < 0) begin
    tb_error($sformatf("%s: no spare retained", what));
    return;
  end
  plant_retention_flips(bank, words, first_word);
  if (pcs_model_power_expect_wake(bank, 0) != 0) begin
    tb_error($sformatf("%s: the model expects bank %0d to pass its wake check", what, bank));
  end
  if (pcs_model_power_wake_first_fail(bank) != first_word) begin
    tb_error($sformatf("%s: the model expects the first failure of bank %0d at word %0d, not %0d",
                       what, bank, pcs_model_power_wake_first_fail(bank), first_word));
  end
  wait_pin_request(bank, 1'b0, 200_000, wake);
  if (wake < 0) begin
    tb_error($sformatf("%s: retained spare %0d never woken", what, bank));
    return;
  end
  read_rot_status(rot);
  armed = rot.armed ? rot.armed_bank : -1;
  $display("%s: spare %0d retained from %0d with %0d flips, woken at %0d for bank %0d", what, bank,
           since, words.size(), wake, armed);

  // the failure moves the choice to the other spare
  deadline = cycle + 20_000;
  do begin
    wait_cycles(16);
    read_rot_status(rot);
  end while (!(rot.chosen && rot.chosen_bank != bank) && rot.armed && cycle < deadline);
  if (rot.chosen && rot.chosen_bank != bank) begin
    next_spare = rot.chosen_bank;
  end
  $display("%s: spare %0d chosen in its place by %0d", what, next_spare, cycle);
  if (next_spare < 0) begin
    tb_error($sformatf("%s: no spare chosen after bank %0d failed its wake check", what, bank));
  end
  if (armed >= 0) begin
    bit seen;
    int now_role;
    int now_owner;
    wait_role(armed, PwrRoleTesting, 60_000, seen);
    if (!seen) begin
      tb_error($sformatf("%s: armed bank %0d never left service", what, armed));
    end else if (next_spare >= 0) begin
      bank_role(next_spare, now_role, now_owner);
      if (now_role > PwrRoleReadout) begin
        tb_error($sformatf("%s: bank %0d left service, spare %0d did not take its place", what,
                           armed, next_spare));
      end
    end
  end
endtask

task automatic test_pwr_wake_fail_cam();
  int words[$] = '{77, 300, 301, 1000};
  int expected_cam[$];
  int bank;
  int next_spare;
  bit seen;

  pwr_boot();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrPaceUnits, PwrTimeoutReset, PwrSlot);
  pcs_model_cam_open(1);
  pwr_wait_tests(2, 400_000);
  clear_alarms();
  wake_fail_case(words, "pwr_wake_fail_cam", bank, next_spare);
  if (bank < 0) begin
    return;
  end
  // with the CAM open to reads the model leaves the repair reports to the test
  foreach (words[index]) begin
    pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), bank, words[index], -1);
  end

  // every failing word repaired, the retest with the program in force passes
  foreach (words[index]) begin
    expected_cam.push_back(bank * 1024 + words[index]);
  end
  wait_count(hdr("PCS_CLASS_REPAIR"), words.size(), 20_000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d's failing words were not repaired", bank));
  end
  wait_role(bank, PwrRoleReady, 20_000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not ready after its retest", bank));
  end
  check_cam(expected_cam, "pwr_wake_fail_cam after the repair");
  pwr_check_counts("pwr_wake_fail_cam", 1, 0);
  pwr_check_alarms("pwr_wake_fail_cam", alarm_bit("PCS_ALARM_MARCH_FAIL"));
  expect_rotation_goes_on(4, 60_000, "pwr_wake_fail_cam");
  pwr_finish("pwr_wake_fail_cam", 32'h13ff);
endtask

task automatic test_pwr_wake_fail_retire();
  int words[$];
  int bank;
  int next_spare;
  bit seen;

  for (int word = 512; word < 512 + 17; word++) begin
    words.push_back(word);
  end
  pwr_boot();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrPaceUnits, PwrTimeoutReset, PwrSlot);
  pcs_model_cam_open(1);
  pwr_wait_tests(2, 400_000);
  clear_alarms();
  wake_fail_case(words, "pwr_wake_fail_retire", bank, next_spare);
  if (bank < 0) begin
    return;
  end
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), bank, 0, -1);
  wait_role(bank, PwrRoleRetired, 20_000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d with 17 failing words was not retired", bank));
  end
  check_cam('{}, "pwr_wake_fail_retire after the retirement");
  pwr_check_counts("pwr_wake_fail_retire", 1, 0);
  pwr_check_alarms("pwr_wake_fail_retire", alarm_bit("PCS_ALARM_MARCH_FAIL") |
                   alarm_bit("PCS_ALARM_RETIRE"));
  expect_rotation_goes_on(4, 80_000, "pwr_wake_fail_retire with one spare");
  pwr_finish("pwr_wake_fail_retire", 32'h13ff);
endtask
