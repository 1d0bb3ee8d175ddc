// two failing rows in one bank take both spare rows; histograms run through both
task automatic test_boot_two_rows();
  // channel 2's accumulate bank
  int bank = 4;
  int rows[2] = '{3, 17};
  int peak[NumChannels];
  int watches[$];
  int popped;
  logic [7:0] entry[2];

  init_roles();
  @(negedge clk);
  fuse_defaults();
  boot_row_stuck(bank, rows[0], 1'b0);
  boot_row_unwritable(bank, rows[1]);
  boot_with_strap(1'b1, "boot_two_rows");
  pcs_boot_expect_reports();
  if (pcs_boot_entry(bank, 0) != 'h60 + rows[0] || pcs_boot_entry(bank, 1) != 'h60 + rows[1]) begin
    tb_error($sformatf(
             "model: bank %0d entries 0x%02x 0x%02x",
             bank,
             pcs_boot_entry(
                 bank, 0
             ),
             pcs_boot_entry(
                 bank, 1
             )
             ));
  end
  wait_cycles(300);
  check_boot_outcome("boot_two_rows");
  read_row_map(bank, entry);
  $display("boot_two_rows: bank %0d ROW_MAP entries 0x%02x 0x%02x", bank, entry[0], entry[1]);

  // events on both repaired rows of channel 2, and the faulty physical rows never reached
  foreach (rows[index]) begin
    watch_row(bank, rows[index], watches);
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = channel == 2 ? 32 * rows[0] + 16 : -1;
  end
  row_hits(2, rows[1], 1500, 30);
  boot_traffic(50_000, peak);
  check_unreached(watches, $sformatf("bank %0d physical rows %0d and %0d", bank, rows[0], rows[1]));
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_two_rows: %0d fifo reports matched the model", popped);
endtask
