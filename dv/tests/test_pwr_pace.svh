// the pace in force: the smaller of PWR_PACE and the slot measured on the lowest enabled channel
localparam int PwrLongSlot = 85_000;
localparam int PwrLongPaceUnits = 100;
localparam int PwrSecondSlot = 60_000;
localparam int PwrScaledSlot = 12_000;
localparam int PwrPaceMax = 16'hffff;

task automatic expect_pace(input longint pace, input longint slot, input bit measured,
                           input string what);
  longint seen_pace;
  longint seen_slot;
  bit seen_measured;
  read_pace(seen_pace, seen_slot, seen_measured);
  $display("%s: PACE_STATUS %0d, PACE_SLOT %0d measured %0d", what, seen_pace, seen_slot,
           seen_measured);
  if (seen_pace != pace || seen_measured != measured || (measured && seen_slot != slot)) begin
    tb_error($sformatf(
             "%s: PACE_STATUS %0d, PACE_SLOT %0d measured %0d; expected %0d, %0d measured %0d",
             what,
             seen_pace,
             seen_slot,
             seen_measured,
             pace,
             slot,
             measured
             ));
  end
endtask

// the first measure after channel 0's first boundary, at which its slot became enabled: that
// slot start does not count, the second starts the measure and the third takes it
task automatic first_measure(input string what, input longint register_pace, input longint slot);
  wait_until(tdc.next_slot[0] + 16);
  expect_pace(register_pace, 0, 1'b0, {what, " after channel 0's second boundary"});
  wait_until(tdc.next_slot[0] + 16);
  expect_pace(slot, slot, 1'b1, {what, " after channel 0's third boundary"});
endtask

// share of the spares' time spent in retention or switched off
function automatic real spare_off_share();
  longint off = 0;
  for (int bank = 0; bank < NumBanks; bank++) begin
    off += power.cycles_retained[bank];
  end
  return real'(off) / real'(NumSpares * (cycle - power.stats_from));
endfunction

// a pace register above a 200 us slot: the pace follows the measured slot, also when the lowest
// enabled channel changes
task automatic test_pwr_pace_long();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  longint start;
  longint boundary;
  longint first_start;
  bit applied;
  int armings;
  real share;

  pwr_boot();
  program_short_march();
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(1'b1, hdr("PCS_LENGTH_1024")));
  end
  commit_power(ctrl, PwrLongPaceUnits, PwrTimeoutReset);
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.burst_max[channel] = 8;
    tdc.set_mode(channel, ModeBurst, 400);
  end
  begin_slots(cycle + 20, PwrLongSlot, 1'b0, 0);

  // in force at channel 0's first boundary, before any slot is measured
  wait_global_applied(2 * PwrLongSlot, applied);
  expect_pace(PwrLongPaceUnits * PaceUnit, 0, 1'b0, "pwr_pace_long at the commit");
  first_measure("pwr_pace_long", PwrLongPaceUnits * PaceUnit, PwrLongSlot);

  // armings a slot apart, spares retained in between
  pwr_wait_tests(2, 400_000);
  power_clear_stats();
  start = cycle;
  pwr_monitor_start(1'b1);
  wait_cycles(4 * PwrLongSlot);
  share = spare_off_share();
  armings = pwr_stat_armings;
  $display("pwr_pace_long: %0d armings in %0d cycles, spares retained %.2f of the time", armings,
           cycle - start, share);
  if (armings < 3 || armings > 5 || pwr_stat_pace_judged < 2) begin
    tb_error($sformatf("%0d armings in four slots of %0d cycles (%0d pace intervals judged)",
                       armings, PwrLongSlot, pwr_stat_pace_judged));
  end
  if (share < 0.5) begin
    tb_error($sformatf("spares retained %.2f of the time with a pace of a slot", share));
  end

  // channel 0 disabled: measuring restarts on channel 1, whose slots are shorter
  pwr_mon_hold = 1'b1;
  wr(ch_cfg_reg(0), cfg_value(1'b0, hdr("PCS_LENGTH_1024")));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  boundary = tdc.next_slot[0];
  tdc.start_slots(1, tdc.next_slot[1], PwrSecondSlot, 0);
  wait_until(boundary + 16);
  first_start = tdc.next_slot[1];
  wait_until(first_start + 16);
  expect_pace(PwrLongSlot, PwrLongSlot, 1'b1, "pwr_pace_long at channel 1's first slot start");
  wait_until(first_start + PwrSecondSlot - 64);
  expect_pace(PwrLongSlot, PwrLongSlot, 1'b1, "pwr_pace_long before channel 1's second start");
  wait_until(first_start + PwrSecondSlot + 16);
  expect_pace(PwrSecondSlot, PwrSecondSlot, 1'b1, "pwr_pace_long after channel 1's second start");
  pwr_mon_quiet(PwrSecondSlot);
  pwr_mon_hold = 1'b0;
  wait_cycles(2 * PwrSecondSlot);
  pwr_finish("pwr_pace_long");
endtask

// the pace register at its maximum: the pace in force is the measured slot, and the rotation
// tests every bank about once per slot
task automatic test_pwr_pg5_pace();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  longint start;
  longint deadline;
  longint period;
  bit all_back;
  real mean;
  int start_seq[NumBanks];
  bit tested[NumBanks];

  pwr_boot();
  pwr_configure(ctrl, PwrPaceMax, PwrTimeoutReset, PwrScaledSlot);
  expect_pace(longint'(PwrPaceMax) * PaceUnit, 0, 1'b0, "pwr_pg5_pace at the commit");
  first_measure("pwr_pg5_pace", longint'(PwrPaceMax) * PaceUnit, PwrScaledSlot);
  pwr_wait_tests(2, 400_000);

  // every bank through a new test
  power_clear_stats();
  for (int bank = 0; bank < NumBanks; bank++) begin
    int unsigned data;
    rd(bank_state_reg(bank), data);
    start_seq[bank] = get_field(data, "PCS_BANK_STATE_TEST_SEQ");
    tested[bank] = 1'b0;
  end
  start = cycle;
  pwr_monitor_start(1'b1);
  deadline = cycle + 40 * PwrScaledSlot;
  do begin
    wait_cycles(2000);
    all_back = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!tested[bank]) begin
        int unsigned data;
        rd(bank_state_reg(bank), data);
        tested[bank] = get_field(data, "PCS_BANK_STATE_TEST_SEQ") != start_seq[bank];
      end
      all_back &= tested[bank];
    end
  end while (!all_back && cycle < deadline);
  period = cycle - start;
  mean = pwr_stat_armings > 1 ? real'(period) / real'(pwr_stat_armings) : 0.0;
  $display("pwr_pg5_pace: every bank tested in %0d cycles, %.1f slots, %0d armings, %.0f cycles per arming (pace %0d)",
           period, real'(period) / real'(PwrScaledSlot), pwr_stat_armings, mean, PwrScaledSlot);
  expect_pace(PwrScaledSlot, PwrScaledSlot, 1'b1, "pwr_pg5_pace during rotation");
  if (!all_back) begin
    tb_error($sformatf("not every bank tested within 40 slots"));
  end
  if (pwr_stat_pace_judged < NumBanks / 2 || mean < PwrScaledSlot || mean > 2 * PwrScaledSlot) begin
    tb_error($sformatf("%0d armings judged, %.0f cycles per arming at a pace of %0d",
                       pwr_stat_pace_judged, mean, PwrScaledSlot));
  end
  pwr_finish("pwr_pg5_pace");
endtask
