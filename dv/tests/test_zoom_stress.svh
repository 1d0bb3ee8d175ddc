// the gated-spare stress scenario with half the channels zoomed: every engine at once, readout
// backpressure, reference traffic over APB, windows that follow their targets, and same-word
// bursts in the fine region
task automatic test_zoom_stress();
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
  longint offered;
  longint accepted;
  longint lost_cycles;
  longint counter_errors;
  longint overruns;
  longint zoomed_slots;
  // fine beats with two reference reads in each packet of a zoomed channel
  int straddling[NumChannels];
  longint two_read_floor;
  int popped;
  int gatings;
  bit applied;
  int idle_wait = 1000;

  if (!$value$plusargs("run_cycles=%d", run_cycles)) begin
    run_cycles = 200_000;
  end
  pwr_boot();
  fill_ref_store();
  for (int sample = 0; sample < 8; sample ++) begin
    bit differs;
    int waits;
    stress_ref_compare(stress_apb_word(), differs, waits);
    if (waits < idle_wait) begin
      idle_wait = waits;
    end
  end

  program_short_march();
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), hdr("PCS_SCRUB_INTERVAL_MIN"));
  program_tte_pause_free();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")) | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT")));
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(1'b1, stress_length_code(channel)));
  end
  commit_power(pwr_ctrl(1'b1, 1'b1), PwrStressPaceUnits, PwrTimeoutReset);

  // one event per cycle everywhere; the odd channels zoomed, the even ones as in the stress test
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    tdc.drain_window[channel] = 10;
    if (channel % 2) begin
      // k of 2 or 3 leaves a fine region at 1,024 and 2,048 bins, and the window start makes a
      // fine word straddle every reference word edge in the fine region
      int coarse = stress_length_code(channel) == hdr("PCS_LENGTH_2048") ? 2 : 3;
      int fine = 2 + channel / 2 % 2;
      int span = map_fine_bins(
          bin_map_value(coarse, 1'b1, fine, 0), stress_length_code(channel)
      ) << fine;
      int start = straddling_start($urandom_range(26000, 2000), fine, span);
      write_map(channel, bin_map_value(coarse, 1'b1, fine, start));
      straddling[channel] = span >> (coarse + 5);
      zoom_targets(channel, start + 200, 30, $urandom_range(200, 20), 800);
      tdc.set_mode(channel, ModeTarget, 1000);
      axis.follow[channel] = 1'b1;
    end else begin
      tdc.bin_limit[channel]   = (1024 << stress_length_code(channel)) + 16;
      tdc.peak_word[channel]   = $urandom_range(200, 20);
      tdc.peak_spread[channel] = 6;
      tdc.set_mode(channel, ModeFullBurst);
    end
  end
  zoom_host_straddle = 1'b1;
  zoom_host_start();
  begin_slots(cycle + 20, 26_000, 1'b0, 500);
  axis.always_ready();
  axis.stall_max = 400;
  wait_global_applied(60_000, applied);
  pwr_wait_tests(2, 400_000);
  tests_done(done_before);
  $display("zoom_stress: %0d: traffic starts after %0d bank tests", cycle, done_before);

  pwr_mon_gap = 1000;
  pwr_monitor_start(1'b1);
  stress_apb_traffic();
  tte_position(tte_first, locked);
  scrub_status(scrub_last, fixes);
  stop_at = cycle + run_cycles;
  chunk   = 0;
  while (cycle < stop_at) begin
    stress_apb_gap = chunk % 4 == 3 ? 2 : 250;
    if (chunk % 2 == 0) begin
      axis.ready_percent   = 100;
      axis.stall_per_mille = 1;
    end else begin
      axis.ready_percent   = 80;
      axis.stall_per_mille = 0;
    end
    wait_until(cycle + 20_000);
    scrub_status(next, fixes);
    scrub_words += (next - scrub_last + RefWords) % RefWords;
    scrub_last = next;
    chunk++;
  end
  axis.always_ready();
  stress_apb_on = 1'b0;
  while (!stress_apb_done) begin
    wait_cycles(10);
  end
  pwr_monitor_stop();
  zoom_host_stop();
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
    overruns += pcs_model_expect(channel, ModelOverruns);
    rd(ch_reg("ACCEPTED", channel), value);
    lost_cycles += pcs_model_expect(channel, ModelAccepted) - value;
    counter_errors += longint'(value) != pcs_model_expect(channel, ModelAccepted);
    rd(ch_reg("POISON_HITS", channel), value);
    counter_errors += longint'(value) != pcs_model_expect(channel, ModelPoisonHits);
    // every slot of a zoomed channel but the open one ends in a zoomed packet or an overrun
    if (channel % 2) begin
      zoomed_slots += tdc.slots[channel] - 1 - pcs_model_expect(channel, ModelOverruns);
      two_read_floor += (tdc.slots[channel] - 1 - pcs_model_expect(
          channel, ModelOverruns
      )) * straddling[channel];
    end
  end
  check_class_counts(32'h17ff);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x after a run without errors", data));
  end
  drain_fifo(popped);
  pwr_check_counts("zoom_stress", 0, 0);
  pwr_check_errors("zoom_stress");
  for (int bank = 0; bank < NumBanks; bank++) begin
    gatings += power.gatings[bank];
  end
  zoom_report("zoom_stress");

  $display(
      "zoom_stress: %0d cycles of traffic on %0d channels, %0d zoomed, %0d packets, %0d beats, %0d stalled",
      run_cycles, NumChannels, NumChannels / 2, axis.packets, axis.beats, axis.stall_cycles);
  $display(
      "zoom_stress: events offered %0d, accepted %0d, lost or miscounted %0d (counter mismatches %0d, beats against the model %0d)",
      offered, accepted, lost_cycles + counter_errors + axis.beat_errors, counter_errors,
      axis.beat_errors);
  $display(
      "zoom_stress: lost accept cycles %0d, overruns %0d, bank tests %0d, exchanges %0d, gatings %0d",
      lost_cycles, overruns, done_after - done_before, pwr_stat_exchanges, gatings);
  $display(
      "zoom_stress: longest APB reference read wait %0d cycles (%0d idle, limit 64 plus 10), %0d reads, %0d writes; longest readout wait inside a packet with tready high %0d cycles",
      stress_read_wait_max, idle_wait, stress_ref_reads, stress_ref_writes, axis.max_ready_run);
  $display(
      "zoom_stress: transparent test %0d segments, scrubber %0d words, %0d window writes by the host",
      tte_last - tte_first, scrub_words, zoom_host_writes);
  $display(
      "zoom_stress: %0d slots ended on the zoomed channels, %0d fine beats with two reference reads expected from their windows",
      zoomed_slots, two_read_floor);

  if (lost_cycles != 0 || counter_errors != 0 || axis.beat_errors != 0) begin
    tb_error("events lost or miscounted");
  end
  if (stress_read_wait_max > 64 + 10) begin
    tb_error($sformatf("an APB reference read waited %0d cycles", stress_read_wait_max));
  end
  if (axis.max_ready_run > 64 + pcs_pkg::RefReadLatency + 1) begin
    tb_error($sformatf(
             "the readout stalled %0d cycles inside a packet with tready high", axis.max_ready_run
             ));
  end
  if (pcs_model_ref_beat_stat(RefBeatsWrong) != 0 || axis.map_errors != 0) begin
    tb_error("reference bins or maps in packets differ from the model");
  end
  if (done_after - done_before < 4 || pwr_stat_exchanges < 4 || gatings < 4) begin
    tb_error($sformatf(
             "%0d tests, %0d exchanges and %0d gatings during traffic",
             done_after - done_before,
             pwr_stat_exchanges,
             gatings
             ));
  end
  if (tte_last - tte_first < Segments / 4) begin
    tb_error($sformatf("the transparent test covered %0d segments", tte_last - tte_first));
  end
  zoom_require("zoom_stress", ZoomFineEvents, run_cycles);
  if (axis.zoomed_packets < zoomed_slots) begin
    tb_error($sformatf(
             "zoom_stress: %0d packets with a fine region, %0d slots driven on the zoomed channels",
             axis.zoomed_packets,
             zoomed_slots
             ));
  end
  zoom_require("zoom_stress", ZoomTwoReadBeats, two_read_floor);
  zoom_check_two_reads("zoom_stress");
  zoom_require("zoom_stress", ZoomMapChanges, 4 * NumChannels);
endtask
