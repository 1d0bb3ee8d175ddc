// a fuse macro that stops answering: one timeout error, the load ends with the records read so
// far, boot completes on time and the block works normally
task automatic test_fuse_timeout();
  int silent[2] = '{0, 7};

  init_roles();
  for (int round = 0; round < 2; round++) begin
    fuse_outcome_t outcome;
    logic [7:0] expected[NumBanks][2];
    longint unanswered;
    longint latest;
    int loaded = 0;
    int popped;
    int unsigned data;

    @(negedge clk);
    fuse_defaults();
    for (int bank = 0; bank < NumBanks; bank++) begin
      expected[bank][0] = '0;
      expected[bank][1] = '0;
      fuse_map(bank, bank % 2, 2 * bank + 1);
      if (fuse_word(bank, bank % 2) < silent[round]) begin
        expected[bank][bank%2] = row_entry(1'b1, 1'b0, 1'b0, 2 * bank + 1);
        loaded++;
      end
    end
    if (silent[round] == 0) begin
      fuse.mute = 1'b1;
    end else begin
      fuse.silent_from = silent[round];
    end

    boot_with_fuses(outcome);
    if (!outcome.timed_out || outcome.words_read != silent[round] || outcome.loaded != loaded) begin
      tb_error($sformatf("fuse prediction: timeout %0d after %0d words, %0d loaded",
                         outcome.timed_out, outcome.words_read, outcome.loaded));
    end
    if (fuse.requests != silent[round] + 1) begin
      tb_error($sformatf("%0d fuse words requested, expected %0d", fuse.requests,
                         silent[round] + 1));
    end

    // the load ends 256 cycles into the unanswered word, and boot by the later of it and the
    // reference clear
    unanswered = fuse.request_cycle;
    latest = release_cycle + BootPowerCycles + 8 + PhysWordsPerBank + 16;
    foreach (fuse.reads[index]) begin
      latest += fuse.reads[index].answered - fuse.reads[index].requested + 2;
    end
    latest += FuseTimeoutCycles;
    $display("fuse_timeout round %0d: word %0d requested at %0d, dropped at %0d, boot done at %0d",
             round, silent[round], unanswered - release_cycle, fuse.timeout_cycle - release_cycle,
             boot_done_cycle - release_cycle);
    if (fuse.timeout_cycle - unanswered != FuseTimeoutCycles) begin
      tb_error($sformatf("fuse request dropped %0d cycles after it rose, expected %0d",
                         fuse.timeout_cycle - unanswered, FuseTimeoutCycles));
    end
    if (fuse.timeout_cycle > latest) begin
      tb_error($sformatf("the fuse load ended %0d cycles after reset, bound %0d",
                         fuse.timeout_cycle - release_cycle, latest - release_cycle));
    end

    check_row_map(expected, $sformatf("fuse_timeout round %0d", round));
    check_boot_registers(loaded, 0, 1'b0, $sformatf("fuse_timeout round %0d", round));
    rd(err_count_reg(ClassFuse), data);
    if (data != 1) begin
      tb_error($sformatf("ERR_COUNT[%0d] is %0d, expected one timeout", ClassFuse, data));
    end
    check_class_counts(1 << ClassFuse);
    check_zero_counts(32'h07ff);
    rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
    if (data != (1 << AlarmFuseBit)) begin
      tb_error($sformatf("ALARM_STATUS 0x%08x, only the fuse alarm expected", data));
    end
    check_initial_roles();
    drain_fifo(popped, 1'b1);
    clear_alarms();

    // the block works normally afterwards, through the rows loaded before the timeout
    configure_channels('1, hdr("PCS_LENGTH_4096"));
    for (int channel = 0; channel < NumChannels; channel++) begin
      tdc.bin_limit[channel] = 4096;
      tdc.burst_min[channel] = 1;
      tdc.burst_max[channel] = 8;
      tdc.set_mode(channel, ModeFullBurst);
    end
    begin_slots(cycle + 20, 12_000, 1'b0, 0);
    wait_cycles(25_000);
    flush();
    check_counters();
    check_zero_counts(32'h0eff & ~(1 << ClassFuse));
    check_class_counts(32'h10f | (1 << ClassFuse));
    if (safety.shows_fault()) begin
      tb_error("fault_o shows fault after traffic");
    end
  end
endtask
