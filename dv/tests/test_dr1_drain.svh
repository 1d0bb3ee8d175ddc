task automatic test_dr1_drain();
  longint stop_at;
  longint drained;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_1024"));

  // full-rate same-word bursts in the last ten cycles before every boundary, light traffic otherwise
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeUniform, 50);
  end
  begin_slots(cycle + 20, 5000, 1'b1, 0);
  start_sampler(300);
  stop_at = cycle + 40_000;
  wait_until(stop_at);

  // unaligned boundaries with jitter
  begin_slots(cycle + 100, 5000, 1'b0, 300);
  stop_at = cycle + 40_000;
  wait_until(stop_at);
  stop_sampler();
  flush();
  check_counters();
  check_class_counts(32'h10f);
  for (int channel = 0; channel < NumChannels; channel++) begin
    drained += tdc.drain_events[channel];
  end
  $display("dr1_drain: %0d events in the last 10 cycles before %0d boundaries", drained,
           tdc.slots[0] + tdc.slots[1]);
endtask
