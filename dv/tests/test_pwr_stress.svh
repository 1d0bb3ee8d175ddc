// the stress scenario with gating of spares on and a short pace: every engine at once, readout
// backpressure, reference traffic over APB, and spares gated and woken between exchanges
localparam int PwrStressPaceUnits = 8;

task automatic test_pwr_stress();
  longint run_cycles;
  longint stop_at;
  int chunk;
  int done_before;
  int done_after;
  int tte_first;
  int tte_last;
  bit locked;
  int scrub_last;
  longint scrub_words;
  int fixes;
  int next;
  int unsigned data;
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  longint offered;
  longint accepted;
  longint lost_cycles;
  longint counter_errors;
  int store_mismatches;
  int popped;
  int gatings;
  bit applied;

  if (!$value$plusargs("run_cycles=%d", run_cycles)) begin
    run_cycles = 400_000;
  end
  pwr_boot();
  fill_ref_store();

  // the short march so that banks rotate often, every engine on, gating at a short pace
  program_short_march();
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), hdr("PCS_SCRUB_INTERVAL_MIN"));
  program_tte_pause_free();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")) | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT")));
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(1'b1, stress_length_code(channel)));
  end
  commit_power(ctrl, PwrStressPaceUnits, PwrTimeoutReset);

  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = (1024 << stress_length_code(channel)) + 16;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    tdc.peak_word[channel] = channel % 2 ? -1 : $urandom_range(200, 20);
    tdc.peak_spread[channel] = 6;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, 26_000, 1'b0, 500);
  axis.always_ready();
  axis.stall_max = 400;
  wait_global_applied(60_000, applied);
  rd(hdr("PCS_ACTIVE_TEST_CTRL_OFFSET"), data);
  if (data != 7) begin
    tb_error($sformatf("ACTIVE_TEST_CTRL 0x%08x after the commit, 0x7 expected", data));
  end
  pwr_wait_tests(2, 400_000);
  tests_done(done_before);

  pwr_mon_gap = 1000;
  pwr_monitor_start(1'b1);
  stress_apb_traffic();
  stress_watch_beats();
  tte_position(tte_first, locked);
  scrub_status(scrub_last, fixes);
  stop_at = cycle + run_cycles;
  chunk = 0;
  while (cycle < stop_at) begin
    bit planted;
    stress_apb_gap = chunk % 4 == 3 ? 2 : 250;
    if (chunk % 2 == 0) begin
      axis.ready_percent   = 100;
      axis.stall_per_mille = 1;
    end else begin
      axis.ready_percent   = 80;
      axis.stall_per_mille = 0;
    end
    if (cycle < stop_at - run_cycles / 3 && stress_planted.size() < 8) begin
      stress_plant(planted);
    end
    wait_until(cycle + 20_000);
    scrub_status(next, fixes);
    scrub_words += (next - scrub_last + RefWords) % RefWords;
    scrub_last = next;
    chunk++;
  end
  axis.always_ready();
  stress_beat_watch = 1'b0;
  stress_apb_on = 1'b0;
  while (!stress_apb_done) begin
    wait_cycles(10);
  end
  pwr_monitor_stop();
  tests_done(done_after);
  tte_position(tte_last, locked);

  // engines off, then every packet and counter
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_global_applied(60_000, applied);
  wait_cycles(8000);
  flush();
  check_counters();
  for (int channel = 0; channel < NumChannels; channel++) begin
    int unsigned value;
    offered += pcs_model_stat(channel, StatOffered);
    accepted += pcs_model_expect(channel, ModelAccepted);
    rd(ch_reg("ACCEPTED", channel), value);
    lost_cycles += pcs_model_expect(channel, ModelAccepted) - value;
    counter_errors += longint'(value) != pcs_model_expect(channel, ModelAccepted);
    rd(ch_reg("POISON_HITS", channel), value);
    counter_errors += longint'(value) != pcs_model_expect(channel, ModelPoisonHits);
  end
  scrub_status(next, fixes);
  foreach (stress_planted[addr]) begin
    void'(pcs_model_ref_poke(addr, stress_planted[addr], cycle));
  end
  if (fixes != stress_planted.size()) begin
    tb_error($sformatf("SCRUB_STATUS shows %0d write-backs, %0d errors were planted", fixes,
                       stress_planted.size()));
  end
  for (int addr = 0; addr < RefWords; addr++) begin
    bit differs;
    int waits;
    stress_ref_compare(addr, differs, waits);
    store_mismatches += differs;
  end
  check_class_counts(32'h17ff);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x after a run without errors", data));
  end
  drain_fifo(popped);
  pwr_check_counts("pwr_stress", 0, 0);
  pwr_check_errors("pwr_stress");
  power_report("pwr_stress");
  pwr_monitor_report("pwr_stress");
  for (int bank = 0; bank < NumBanks; bank++) begin
    gatings += power.gatings[bank];
  end

  $display("pwr_stress: %0d cycles of traffic on %0d channels, %0d packets, %0d beats, %0d stalled",
           run_cycles, NumChannels, axis.packets, axis.beats, axis.stall_cycles);
  $display("pwr_stress: events offered %0d, accepted %0d, lost or miscounted %0d, bank tests %0d, exchanges %0d, gatings %0d",
           offered, accepted, lost_cycles + counter_errors + axis.beat_errors,
           done_after - done_before, pwr_stat_exchanges, gatings);
  $display("pwr_stress: transparent test %0d segments, scrubber %0d words, %0d errors planted, store differs in %0d words",
           tte_last - tte_first, scrub_words, stress_planted.size(), store_mismatches);
  if (lost_cycles != 0 || counter_errors != 0 || axis.beat_errors != 0) begin
    tb_error("events lost or miscounted");
  end
  if (done_after - done_before < 10 || pwr_stat_exchanges < 10 || gatings < 10) begin
    tb_error($sformatf("%0d tests, %0d exchanges and %0d gatings during traffic",
                       done_after - done_before, pwr_stat_exchanges, gatings));
  end
  if (tte_last - tte_first < Segments / 2 || stress_planted.size() < 3) begin
    tb_error($sformatf("the transparent test covered %0d segments and %0d errors were planted",
                       tte_last - tte_first, stress_planted.size()));
  end
  if (pwr_stat_pace_judged < 5 || pwr_stat_choice_judged < 5) begin
    tb_error("the monitor judged too few armings or choices");
  end
endtask
