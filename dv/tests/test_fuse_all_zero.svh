// an unpowered fuse block reads all zero: every record is refused, nothing is loaded, the alarm
// is raised and boot completes
task automatic test_fuse_all_zero();
  fuse_outcome_t outcome;
  logic [7:0] expected[NumBanks][2];
  int popped;
  int unsigned data;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  for (int bank = 0; bank < NumBanks; bank++) begin
    fuse_map(bank, 0, bank % 32);
    expected[bank][0] = '0;
    expected[bank][1] = '0;
  end
  fuse.all_zero = 1'b1;

  boot_with_fuses(outcome);
  if (outcome.loaded != 0 || outcome.refused != 2 * NumBanks) begin
    tb_error($sformatf("fuse prediction: %0d loaded, %0d refused", outcome.loaded,
                       outcome.refused));
  end
  foreach (fuse.reads[index]) begin
    if (fuse.reads[index].data !== 16'h0000) begin
      tb_error($sformatf("fuse word %0d answered 0x%04x from the all-zero block",
                         fuse.reads[index].addr, fuse.reads[index].data));
    end
  end
  check_row_map(expected, "fuse_all_zero");
  check_boot_registers(0, 2 * NumBanks, 1'b0, "fuse_all_zero");
  rd(err_count_reg(ClassFuse), data);
  if (data != 2 * NumBanks) begin
    tb_error($sformatf("ERR_COUNT[%0d] is %0d, expected %0d", ClassFuse, data, 2 * NumBanks));
  end
  check_class_counts(1 << ClassFuse);
  check_zero_counts(32'h07ff);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != (1 << AlarmFuseBit)) begin
    tb_error($sformatf("ALARM_STATUS 0x%08x, only the fuse alarm expected", data));
  end
  if (!safety.shows_fault()) begin
    tb_error("fault_o shows no fault with the fuse alarm set");
  end
  check_initial_roles();
  drain_fifo(popped, 1'b1);
  clear_alarms();

  // the block histograms normally on its unrepaired banks
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeBurst, 400);
  end
  begin_slots(cycle + 20, 1600 * NumChannels, 1'b0, 0);
  wait_cycles(3 * 1600 * NumChannels + 2000);
  flush();
  check_counters();
  check_zero_counts(32'h0eff & ~(1 << ClassFuse));
  check_class_counts(32'h10f | (1 << ClassFuse));
endtask
