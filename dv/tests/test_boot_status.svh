// BOOT_STATUS read back to back through a boot without the boot test: phase 4 (done) only
// while boot_done_o is high, and the boot registers hold once boot is done
task automatic test_boot_status();
  fuse_outcome_t outcome;
  int unsigned held[8];
  int unsigned later[8];
  int unsigned offsets[8];
  longint early_done = -1;
  int early_reads = 0;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  fuse_map(1, 0, 7);
  fuse_mark_bad(2, 1);
  boot_with_fuses(outcome);

  // the sequence table gives phase 4 as boot_done_o high
  foreach (boot_samples[index]) begin
    if (boot_samples[index].phase == BootPhaseDone && boot_samples[index].done < boot_done_cycle) begin
      early_reads++;
      if (early_done < 0) begin
        early_done = boot_samples[index].done;
      end
    end
  end
  if (early_reads > 0) begin
    tb_error($sformatf(
             "BOOT_STATUS.phase read 4 (done) %0d times from %0d cycles after reset, boot_done_o rose at %0d",
             early_reads,
             early_done - release_cycle,
             boot_done_cycle - release_cycle
             ));
  end
  check_boot_registers(outcome.loaded, outcome.refused, 1'b0, "boot_status");

  // every boot register holds its value after boot, through traffic
  offsets = '{BootStatusOffset, BootFuseOffset, BootRepairOffset, BootCyclesOffset,
              BootRetired0Offset, BootRetired1Offset, RowMapOffset, RowMapOffset + 4};
  foreach (offsets[index]) begin
    rd(offsets[index], held[index]);
  end
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeBurst, 400);
  end
  begin_slots(cycle + 20, 1600 * NumChannels, 1'b0, 0);
  wait_cycles(3 * 1600 * NumChannels);
  flush();
  check_counters();
  foreach (offsets[index]) begin
    rd(offsets[index], later[index]);
    if (later[index] != held[index]) begin
      tb_error($sformatf("boot register 0x%03x read 0x%08x after boot and 0x%08x after traffic",
                         offsets[index], held[index], later[index]));
    end
  end
endtask
