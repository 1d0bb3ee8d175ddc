task automatic test_dr2_disable();
  int unsigned data;
  int passed;
  longint deadline;
  int channel;
  int before_exchanges;

  init_roles();
  reset_and_init();
  program_short_march();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int index = 0; index < NumChannels; index++) begin
    tdc.bin_limit[index] = 1024;
    tdc.set_mode(index, ModeBurst, 300);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 100);
  start_sampler(150);

  // a spare must have passed before the readout stalls; the first tests run the reset program,
  // and a ready bank may be exchanged before a poll sees it
  deadline = cycle + 200_000;
  do begin
    wait_cycles(1000);
    tests_done(passed);
  end while (passed == 0 && cycle < deadline);
  $display("dr2_disable: %0d tests passed by %0d", passed, cycle);
  if (passed == 0) begin
    tb_error("no bank passed its test");
  end

  for (int round = 0; round < NumChannels; round++) begin
    channel = (round + 2) % NumChannels;
    before_exchanges = exchanges_of[channel];

    // stall the readout, then disable the channel at its next boundary
    axis.hold_low(9000);
    wait_cycles(500);
    wr(ch_cfg_reg(channel), cfg_value(1'b0, hdr("PCS_LENGTH_1024")));
    wr(hdr("PCS_COMMIT_OFFSET"), 1 << channel);
    wait_cycles(8000);
    rd(hdr("PCS_STATUS_OFFSET"), data);
    $display(
        "round %0d: channel %0d disabled during the stall, STATUS 0x%08x, %0d exchanges seen so far",
        round, channel, data, exchanges_seen);

    // readout resumes with the channel disabled, then the channel comes back
    wait_cycles(8000);
    wr(ch_cfg_reg(channel), cfg_value(1'b1, hdr("PCS_LENGTH_1024")));
    wr(hdr("PCS_COMMIT_OFFSET"), 1 << channel);
    wait_cycles(4000);
    $display("round %0d: %0d exchanges seen while channel %0d was disabled", round,
             exchanges_of[channel] - before_exchanges, channel);
  end
  stop_sampler();
  flush();
  check_counters();
  check_class_counts(32'h10f);
  $display("dr2_disable: %0d stable role snapshots, %0d unstable, %0d exchanges seen", snapshots,
           unstable_snapshots, exchanges_seen);
  if (snapshots < 20) begin
    tb_error($sformatf("only %0d stable role snapshots", snapshots));
  end
endtask
