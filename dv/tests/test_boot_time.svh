// the boot test of every bank on a block without faults, at the size of the build; the boot time
// is read from BOOT_CYCLES and printed on one line
task automatic test_boot_time();
  int unsigned data;
  longint estimate;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  boot_with_strap(1'b1, "boot_time");
  check_boot_outcome("boot_time");
  rd(BootCyclesOffset, data);
  estimate = pcs_boot_cycles_estimate(RefWords);
  $display("boot_time: %0d channels, %0d banks, boot test on, BOOT_CYCLES %0d (%.2f ms at 425 MHz), model estimate %0d",
           NumChannels, NumBanks, data, real'(data) / 425.0e3, estimate);
  if (longint'(data) > estimate + pcs_boot_cycles_tolerance() ||
      longint'(data) + pcs_boot_cycles_tolerance() < estimate) begin
    tb_error($sformatf("boot_time: BOOT_CYCLES %0d, model estimate %0d +- %0d", data, estimate,
                       pcs_boot_cycles_tolerance()));
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("boot_time: ALARM_STATUS 0x%08x after a boot without faults", data));
  end
endtask
