// three failing rows in one bank do not fit the two spare rows: single failing words go to the
// CAM and the retest passes, whole failing rows overflow the word log and retire the bank
task automatic test_boot_three_rows();
  // channel 2's readout bank takes the CAM, channel 3's accumulate bank is retired
  int cam_bank = 5;
  int words[3] = '{2 * 32 + 7, 12 * 32, 25 * 32 + 31};
  int bits[3] = '{0, 29, 54};
  int row_bank = 6;
  int rows[3] = '{1, 4, 30};
  int peak[NumChannels];
  int popped;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  foreach (words[index]) begin
    boot_word_stuck(cam_bank, words[index], bits[index], 1'b1);
  end
  foreach (rows[index]) begin
    boot_row_stuck(row_bank, rows[index], index % 2);
  end
  boot_with_strap(1'b1, "boot_three_rows");
  pcs_boot_expect_reports();
  if (pcs_boot_value(
          BootCamBanks
      ) != 1 || pcs_boot_value(
          BootCamUsed
      ) != 3 || pcs_boot_entry(
          cam_bank, 0
      ) != 0 || !pcs_boot_retired(
          row_bank
      ) || pcs_boot_retired(
          cam_bank
      )) begin
    tb_error("model: bank 5 not repaired from the CAM or bank 6 not retired");
  end
  wait_cycles(300);
  check_boot_outcome("boot_three_rows");

  // histograms through the CAM words on channel 2, while channel 3 runs on banks 7 and 8
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = -1;
  end
  peak[2] = words[1];
  row_hits(2, words[0] / 32, 600, 40);
  fork
    begin
      wait_cycles(24_000);
      row_hits(2, words[2] / 32, 600, 40);
    end
  join_none
  boot_traffic(60_000, peak);
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_three_rows: %0d fifo reports matched the model", popped);
endtask
