// a spare repaired from the CAM and then retired for a power error frees its entries, and a later
// wake check that fails on more words than were left free is repaired, not retired

// role of a bank once it has left testing, -1 if it is still testing at the limit
task automatic wait_left_testing(input int bank, input longint limit, output int role);
  int owner;
  longint deadline = cycle + limit;
  do begin
    wait_cycles(32);
    bank_role(bank, role, owner);
  end while (role == PwrRoleTesting && cycle < deadline);
  if (role == PwrRoleTesting) begin
    role = -1;
  end
endtask

task automatic test_pwr_cam_retire();
  int first_words[$] = '{5, 130, 131, 260, 399, 512, 640, 777, 901, 1020};
  int second_words[$] = '{10, 11, 200, 333, 334, 450, 600, 601, 700, 850, 990, 1023};
  int expected_cam[$];
  int first_bank;
  int next_spare;
  int last_bank;
  int first_word;
  int role;
  int entries;
  int unsigned repairs;
  longint at;
  longint since;
  longint wake;
  bit seen;

  // the model judges the CAM reads, the repair reports and the retirements
  pwr_boot();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrPaceUnits, PwrTimeoutReset, PwrSlot);
  pcs_model_cam_open(0);
  pwr_wait_tests(2, 400_000);
  clear_alarms();
  check_cam('{}, "pwr_cam_retire before the first wake check");

  // first spare: its failed wake check takes ten entries, and its retest passes
  wake_fail_case(first_words, "pwr_cam_retire", first_bank, next_spare);
  if (first_bank < 0) begin
    return;
  end
  wait_count(hdr("PCS_CLASS_REPAIR"), first_words.size(), 20_000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d's failing words were not repaired", first_bank));
  end
  wait_left_testing(first_bank, 20_000, role);
  $display("pwr_cam_retire: bank %0d in role %0d after its retest", first_bank, role);
  if (role < 0 || role == PwrRoleRetired) begin
    tb_error($sformatf(
             "bank %0d in role %0d after its retest, ready or in use expected", first_bank, role));
    return;
  end
  foreach (first_words[index]) begin
    expected_cam.push_back(first_bank * 1024 + first_words[index]);
  end
  check_cam(expected_cam, "pwr_cam_retire after the first repair");

  // the repaired bank is a retained spare again, and its acknowledge falls without a request
  // a pace that expires as the retest passes sends the bank straight into service, so the wait
  // covers a turn in service, its next test and its gating. The alarms are cleared first to keep
  // the fall close to the retention, ahead of an arming that would wake the spare.
  clear_alarms();
  wait_retained(first_bank, longint'(NumBanks) * 4 * PwrSlot, seen);
  if (!seen) begin
    tb_error($sformatf("repaired bank %0d was never retained as a spare", first_bank));
    return;
  end
  since = power.last_ack_edge[first_bank];
  $display("pwr_cam_retire: repaired bank %0d retained from %0d", first_bank, since);
  expect_power_retire(first_bank, PowerErrFallOff);
  pwr_spurious_fall(first_bank, at);
  $display("pwr_cam_retire: acknowledge of repaired spare %0d fell at %0d", first_bank, at);

  // a request that falls before the synchronized acknowledge makes the fall a plain wake
  wake = pwr_edge_at(first_bank, PwrLogRequest, 1'b0, since);
  if (wake >= 0 && at >= 0 && wake <= at + 3) begin
    tb_error($sformatf(
             "spare %0d was woken at %0d, as its acknowledge fell at %0d", first_bank, wake, at));
  end
  wait_role(first_bank, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its acknowledge fell", first_bank));
  end
  wait_cycles(PwrReadSlack);
  check_cam('{}, "pwr_cam_retire after the power error");
  pwr_check_alarms("pwr_cam_retire after the power error", alarm_bit("PCS_ALARM_POWER") | alarm_bit(
                   "PCS_ALARM_RETIRE"));

  // the last spare fails its wake check on twelve words, which fit only in freed entries
  entries = hdr("PCS_CAM_ENTRIES");
  if (second_words.size() <= entries - first_words.size() || second_words.size() > entries) begin
    tb_error($sformatf(
             "%0d words for the last spare do not need the %0d freed entries",
             second_words.size(),
             first_words.size()
             ));
  end
  clear_alarms();
  wait_retained_spare(first_bank, 400_000, last_bank, since);
  if (last_bank < 0) begin
    tb_error("the last spare was never retained");
    return;
  end
  plant_retention_flips(last_bank, second_words, first_word);
  if (pcs_model_power_expect_wake(last_bank, 0) != 0) begin
    tb_error($sformatf("the model expects bank %0d to pass its wake check", last_bank));
  end
  wait_pin_request(last_bank, 1'b0, 400_000, wake);
  if (wake < 0) begin
    tb_error($sformatf("retained spare %0d never woken", last_bank));
    return;
  end
  $display("pwr_cam_retire: last spare %0d retained from %0d with %0d flips, woken at %0d",
           last_bank, since, second_words.size(), wake);
  wait_count(hdr("PCS_CLASS_REPAIR"), first_words.size() + second_words.size(), 40_000, seen);
  rd(err_count_reg(hdr("PCS_CLASS_REPAIR")), repairs);
  if (!seen) begin
    tb_error($sformatf(
             "bank %0d's %0d failing words were not repaired (%0d repairs in all)",
             last_bank,
             second_words.size(),
             repairs
             ));
  end
  wait_left_testing(last_bank, 40_000, role);
  $display("pwr_cam_retire: bank %0d in role %0d after its retest, %0d repairs in all", last_bank,
           role, repairs);
  if (role < 0 || role == PwrRoleRetired) begin
    tb_error($sformatf("bank %0d in role %0d after its retest, in use expected", last_bank, role));
  end
  expected_cam.delete();
  foreach (second_words[index]) begin
    expected_cam.push_back(last_bank * 1024 + second_words[index]);
  end
  check_cam(expected_cam, "pwr_cam_retire after the second repair");
  pwr_check_counts("pwr_cam_retire", 2, 1);
  pwr_check_alarms("pwr_cam_retire after the second repair", alarm_bit("PCS_ALARM_MARCH_FAIL"));
  expect_rotation_goes_on(3, 100_000, "pwr_cam_retire with one spare");
  pwr_finish("pwr_cam_retire", 32'h13ff);
endtask
