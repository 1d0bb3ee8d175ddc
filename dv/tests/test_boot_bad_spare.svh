// faulty spare rows and fused rows in the first boot test, which steps over the test rows of spares
// in use: a fused row whose spare row is faulty has that spare marked bad and moves to the other
// spare, an unused faulty spare row is marked bad, and a fused row on a good spare stays fused, the
// faulty physical row it replaces never reached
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
  int spare_reads[$];
  int popped;
  int unsigned data;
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
  $display("boot_bad_spare: model entries bank %0d 0x%02x 0x%02x, bank %0d 0x%02x 0x%02x",
           good_bank, pcs_boot_entry(good_bank, 0), pcs_boot_entry(good_bank, 1), double_bank,
           pcs_boot_entry(double_bank, 0), pcs_boot_entry(double_bank, 1));

  // the outcome worked by hand, against the model
  if (pcs_boot_entry(
          fused_bank, 0
      ) != 'h80 + fused_row || pcs_boot_entry(
          fused_bank, 1
      ) != 'h60 + fused_row || pcs_boot_entry(
          unused_bank, 1
      ) != 'h80) begin
    tb_error("model: the faulty fused spare or the unused faulty spare not marked bad");
  end
  if (pcs_boot_entry(
          good_bank, 0
      ) != 0 || pcs_boot_entry(
          good_bank, 1
      ) != 'h40 + good_row || pcs_boot_entry(
          double_bank, 0
      ) != 'h40 + double_rows[0] || pcs_boot_entry(
          double_bank, 1
      ) != 'h40 + double_rows[1] || pcs_boot_retired(
          good_bank
      ) || pcs_boot_retired(
          double_bank
      ) || pcs_boot_value(
          BootSoftRows
      ) != 1 || pcs_boot_value(
          BootRetiredBanks
      ) != 0) begin
    tb_error("model: a fused row on a good spare did not stay fused");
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

  // good fused spares: valid, source fuse, not bad, and their banks in service
  read_row_map(good_bank, entry);
  if (entry[0] !== 8'h00 || entry[1] !== 8'h40 + 8'(good_row)) begin
    tb_error($sformatf(
             "bank %0d ROW_MAP entries 0x%02x 0x%02x: fused row %0d on good spare 1 not kept",
             good_bank,
             entry[0],
             entry[1],
             good_row
             ));
  end
  read_row_map(double_bank, entry);
  foreach (double_rows[spare]) begin
    if (entry[spare] !== 8'h40 + 8'(double_rows[spare])) begin
      tb_error($sformatf(
               "bank %0d ROW_MAP entry %0d 0x%02x: fused row %0d on good spare %0d not kept",
               double_bank,
               spare,
               entry[spare],
               double_rows[spare],
               spare
               ));
    end
  end
  rd(BootRetired0Offset, data);
  if (data[good_bank] || data[double_bank]) begin
    tb_error($sformatf("BOOT_RETIRED0 0x%08x retires a bank with good fused spares", data));
  end

  // histograms through the moved row and the kept fused rows; the faulty rows and the physical rows
  // under a repair are never reached, and the readout reaches the good spare rows in use
  watch_row(fused_bank, fused_row, watches);
  watch_row(fused_bank, SpareRowBase, watches);
  watch_row(unused_bank, SpareRowBase + 1, watches);
  watch_row(good_bank, good_row, watches);
  foreach (double_rows[spare]) begin
    watch_row(double_bank, double_rows[spare], watches);
  end
  spare_reads.push_back(watch_word(good_bank, 32 * (SpareRowBase + 1) + 24, cycle, 1'b0));
  spare_reads.push_back(watch_word(double_bank, 32 * SpareRowBase + 3, cycle, 1'b0));
  spare_reads.push_back(watch_word(double_bank, 32 * (SpareRowBase + 1) + 8, cycle, 1'b0));
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = -1;
  end
  peak[1] = 32 * fused_row + 16;
  peak[3] = 32 * double_rows[1];
  boot_traffic(50_000, peak);
  check_unreached(watches, "a faulty row, a bad spare row or a physical row under a fused repair");
  foreach (spare_reads[index]) begin
    if (watch_result(spare_reads[index]) < 0) begin
      tb_error($sformatf("good spare row in use never read (watch %0d)", index));
    end
  end
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_bad_spare: %0d fifo reports matched the model", popped);
endtask
