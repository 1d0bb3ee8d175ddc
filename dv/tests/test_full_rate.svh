task automatic test_full_rate();
  int bank[NumChannels];
  int done_before;
  int done_after;
  int tested;
  longint run_cycles;
  longint stop_at;

  if (!$value$plusargs("run_cycles=%d", run_cycles)) begin
    run_cycles = 140_000;
  end
  init_roles();
  reset_and_init();
  program_short_march();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  configure_channels('1, hdr("PCS_LENGTH_1024"));

  // one event per cycle on every channel, same-word bursts, bins past the length now and then
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1040;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    // half the channels peak, the others spread bursts over every word, some past the length
    tdc.peak_word[channel] = channel % 2 ? -1 : $urandom_range(200, 20);
    tdc.peak_spread[channel] = 6;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, 20_000, 1'b0, 500);
  tests_done(done_before);
  wait_cycles(25_000);
  check_active_program();
  start_sampler(400);

  // the first tests run the reset program with its pauses; exchanges are measured after them
  stop_at = cycle + 200_000;
  done_after = done_before;
  while (done_after == done_before && cycle < stop_at) begin
    wait_cycles(5000);
    tests_done(done_after);
  end
  $display("full_rate: first test passed by %0d", cycle);
  stop_at = cycle + run_cycles;
  while (cycle < stop_at) begin
    wait_cycles(5000);
  end
  stop_sampler();
  tests_done(done_after);
  flush();
  check_counters();
  check_class_counts(32'h10f);
  tested = 0;
  for (int bank_index = 0; bank_index < NumBanks; bank_index++) begin
    tested += test_seq[bank_index] != 0;
  end
  $display(
      "full_rate: tests done %0d (%0d during traffic), exchanges seen in %0d stable snapshots: %0d, banks with a completed test: %0d, unstable snapshots %0d",
      done_after, done_after - done_before, snapshots, exchanges_seen, tested, unstable_snapshots);
  for (int channel = 0; channel < NumChannels; channel++) begin
    $display("channel %2d: %0d events in the last 10 cycles before boundaries", channel,
             tdc.drain_events[channel]);
  end
  if (done_after - done_before < 2) begin
    tb_error($sformatf("rotation completed only %0d tests during traffic", done_after - done_before
             ));
  end
  if (snapshots < 10) begin
    tb_error($sformatf("only %0d stable role snapshots", snapshots));
  end
endtask
