task automatic test_backpressure();
  int unsigned data;
  int done_before;
  int done_during;
  int stalls;
  int exchanges_in_stall;
  longint overruns;
  longint dropped;
  longint stop_at;

  init_roles();
  reset_and_init();
  program_short_march();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.peak_word[channel] = $urandom_range(250);
    tdc.set_mode(channel, ModeBurst, 300);
  end
  begin_slots(cycle + 20, 5000, 1'b0, 200);

  // random backpressure, then long stalls once a spare is ready, so that exchanges fall due in
  // them; the first tests run the reset program, whose pauses make them long
  axis.ready_percent = 70;
  start_sampler(200);
  stop_at = cycle + 200_000;
  do begin
    wait_cycles(2000);
    tests_done(done_before);
  end while (done_before == 0 && cycle < stop_at);
  $display("backpressure: first test passed by %0d", cycle);
  if (done_before == 0) begin
    tb_error("no bank test passed");
  end
  stop_at = cycle + 110_000;
  while (cycle < stop_at) begin
    int length;
    length = $urandom_range(9000, 3000);
    tests_done(done_before);
    axis.hold_low(length);
    stalls++;
    wait_cycles(length);
    tests_done(done_during);
    exchanges_in_stall += done_during - done_before;
    wait_cycles($urandom_range(6000, 1000));
  end
  stop_sampler();
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), data);
  $display("backpressure: IRQ_STATUS 0x%02x", data);
  if (!data[hdr("PCS_IRQ_OVERRUN")]) begin
    tb_error("overruns without the overrun interrupt bit");
  end
  axis.always_ready();
  flush();
  check_counters();
  check_class_counts(32'h10f);
  for (int channel = 0; channel < NumChannels; channel++) begin
    overruns += pcs_model_expect(channel, ModelOverruns);
    dropped += pcs_model_stat(channel, StatDropped);
  end
  $display(
      "backpressure: %0d long stalls, %0d cycles with tvalid waiting, %0d slots dropped, %0d overruns, %0d tests passed during stalls, %0d stable role snapshots",
      stalls, axis.stall_cycles, dropped, overruns, exchanges_in_stall, snapshots);
  if (overruns == 0) begin
    tb_error("no overrun: the stalls did not reach a boundary");
  end
  if (exchanges_in_stall == 0) begin
    tb_error("no bank test completed while the readout was stalled");
  end
endtask
