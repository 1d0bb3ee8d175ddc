// a fused row whose spare row is itself faulty: the boot test marks that spare bad and moves the
// row to the other spare; an unused faulty spare row is marked bad. The first boot test reaches a
// fused spare row twice, through its logical row and directly, so even a good spare row in use
// fails it: one fused row on a good spare moves to the other spare, and a bank with both spare
// rows fused is retired
task automatic test_boot_bad_spare();
  // channel 1's accumulate bank: row 11 fused to spare 0, which has a stuck cell
  int fused_bank = 2;
  int fused_row = 11;
  // channel 1's readout bank: its unused spare row 1 cannot be written
  int unused_bank = 3;
  // channel 3's accumulate bank: row 20 fused to a good spare 1
  int good_bank = 6;
  int good_row = 20;
  // channel 3's readout bank: rows 4 and 21 fused to good spares 0 and 1
  int double_bank = 7;
  int double_rows[2] = '{4, 21};
  int peak[NumChannels];
  int watches[$];
  int popped;
  logic [7:0] entry[2];

  init_roles();
  @(negedge clk);
  fuse_defaults();
  fuse_map(fused_bank, 0, fused_row);
  boot_row_stuck(fused_bank, fused_row, 1'b1);
  boot_word_stuck(fused_bank, 1024 + 5, 40, 1'b0);
  boot_row_unwritable(unused_bank, SpareRowBase + 1);
  fuse_map(good_bank, 1, good_row);
  boot_row_stuck(good_bank, good_row, 1'b0);
  foreach (double_rows[spare]) begin
    fuse_map(double_bank, spare, double_rows[spare]);
    boot_row_stuck(double_bank, double_rows[spare], spare % 2);
  end
  boot_with_strap(1'b1, "boot_bad_spare");
  pcs_boot_expect_reports();
  $display("boot_bad_spare: model entries bank %0d 0x%02x 0x%02x, bank %0d 0x%02x 0x%02x",
           fused_bank, pcs_boot_entry(fused_bank, 0), pcs_boot_entry(fused_bank, 1), unused_bank,
           pcs_boot_entry(unused_bank, 0), pcs_boot_entry(unused_bank, 1));
  $display("boot_bad_spare: model entries bank %0d 0x%02x 0x%02x, bank %0d 0x%02x 0x%02x%s",
           good_bank, pcs_boot_entry(good_bank, 0), pcs_boot_entry(good_bank, 1), double_bank,
           pcs_boot_entry(double_bank, 0), pcs_boot_entry(double_bank, 1), pcs_boot_retired(
           double_bank) ? ", retired" : "");
  if (pcs_boot_entry(
          fused_bank, 0
      ) != 'h80 + fused_row || pcs_boot_entry(
          fused_bank, 1
      ) != 'h60 + fused_row || pcs_boot_entry(
          unused_bank, 1
      ) != 'h80) begin
    tb_error("model: the faulty fused spare or the unused faulty spare not marked bad");
  end
  wait_cycles(300);
  check_boot_outcome("boot_bad_spare");
  read_row_map(fused_bank, entry);
  if (entry[0] !== 8'h80 + 8'(fused_row) || entry[1] !== 8'h60 + 8'(fused_row)) begin
    tb_error($sformatf(
             "bank %0d ROW_MAP entries 0x%02x 0x%02x, expected 0x%02x 0x%02x",
             fused_bank,
             entry[0],
             entry[1],
             8'h80 + 8'(fused_row),
             8'h60 + 8'(fused_row)
             ));
  end
  read_row_map(unused_bank, entry);
  if (entry[1] !== 8'h80 || entry[0] !== 8'h00) begin
    tb_error($sformatf(
             "bank %0d ROW_MAP entries 0x%02x 0x%02x: unused spare 1 not marked bad",
             unused_bank,
             entry[0],
             entry[1]
             ));
  end

  // histograms through the moved row; the faulty rows are never reached
  watch_row(fused_bank, fused_row, watches);
  watch_row(fused_bank, SpareRowBase, watches);
  watch_row(unused_bank, SpareRowBase + 1, watches);
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = -1;
  end
  peak[1] = 32 * fused_row + 16;
  peak[3] = 32 * good_row + 16;
  boot_traffic(50_000, peak);
  check_unreached(watches, "a faulty row or a bad spare row");
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_bad_spare: %0d fifo reports matched the model", popped);
endtask
