// gating and wake at the pace under full traffic on every channel
task automatic test_pwr_gating();
  longint pace;
  longint slot;
  bit measured;
  int done_before;
  int done_after;
  int spares_gated;
  longint retained;
  longint stop_at;

  pwr_boot();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrPaceUnits, PwrTimeoutReset, PwrSlot);
  read_pace(pace, slot, measured);
  $display("pwr_gating: PACE_STATUS %0d, PACE_SLOT %0d measured %0d", pace, slot, measured);

  // the first tests of the spares run the reset program, then the pace takes over
  pwr_wait_tests(2, 400_000);
  read_pace(pace, slot, measured);
  $display("pwr_gating: PACE_STATUS %0d, PACE_SLOT %0d measured %0d after the first tests", pace,
           slot, measured);
  if (!measured || slot != PwrSlot || pace != PwrPaceUnits * PaceUnit) begin
    tb_error($sformatf("pace in force %0d and slot %0d (measured %0d), expected %0d and %0d", pace,
                       slot, measured, PwrPaceUnits * PaceUnit, PwrSlot));
  end
  tests_done(done_before);
  power_clear_stats();
  pwr_monitor_start(1'b1);
  stop_at = cycle + 240_000;
  wait_until(stop_at);
  tests_done(done_after);
  pwr_monitor_stop();

  // every spare in the run was put into retention between its test and its arming
  for (int bank = 0; bank < NumBanks; bank++) begin
    spares_gated += power.gatings[bank] != 0;
    retained += power.cycles_retained[bank];
  end
  $display("pwr_gating: %0d tests, %0d exchanges, %0d banks gated, %0d retained cycles in %0d",
           done_after - done_before, pwr_stat_exchanges, spares_gated, retained,
           cycle - power.stats_from);
  if (done_after - done_before < 20 || pwr_stat_exchanges < 20) begin
    tb_error($sformatf("only %0d tests and %0d exchanges in the run", done_after - done_before,
                       pwr_stat_exchanges));
  end
  if (spares_gated < NumBanks / 2 || pwr_request_edges(1'b1, power.stats_from, cycle) <
      pwr_stat_exchanges / 2) begin
    tb_error($sformatf("%0d gatings of %0d banks for %0d exchanges",
                       pwr_request_edges(1'b1, power.stats_from, cycle), spares_gated,
                       pwr_stat_exchanges));
  end
  if (pwr_stat_pace_judged < 10 || pwr_stat_retain_judged + pwr_stat_rises_judged < 10 ||
      pwr_stat_choice_judged < 10 || pwr_stat_exchange_checked < 10) begin
    tb_error("the monitor judged too few armings, gatings, choices or exchanges");
  end
  pwr_check_no_loss("pwr_gating");
  pwr_check_counts("pwr_gating", 0, 0);
  pwr_finish("pwr_gating");
endtask
