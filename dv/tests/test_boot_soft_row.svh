// a whole row of one bank fails the boot test and moves to a spare row by soft repair; histograms
// run through the repaired row
task automatic test_boot_soft_row();
  // channel 1's accumulate bank, in service while the ready spares replace banks 0 and 1
  int bank = 2;
  int row = 9;
  int peak[NumChannels];
  int watches[$];
  int spare_watch;
  int popped;
  int unsigned data;
  logic [7:0] entry[2];

  init_roles();
  @(negedge clk);
  fuse_defaults();
  boot_row_stuck(bank, row, 1'b1);
  boot_with_strap(1'b1, "boot_soft_row");
  pcs_boot_expect_reports();
  if (pcs_boot_entry(bank, 0) != 'h60 + row || pcs_boot_value(BootSoftRows) != 1) begin
    tb_error($sformatf(
             "model: bank %0d entry 0x%02x, %0d soft rows",
             bank,
             pcs_boot_entry(
                 bank, 0
             ),
             pcs_boot_value(
                 BootSoftRows
             )
             ));
  end
  rd(ch_reg("STATE", 1), data);
  if (get_field(data, "PCS_CH_STATE_BANK") != bank) begin
    tb_error(
        $sformatf(
        "channel 1 starts with bank %0d, expected %0d", get_field(data, "PCS_CH_STATE_BANK"), bank
        ));
  end
  wait_cycles(300);
  check_boot_outcome("boot_soft_row");
  read_row_map(bank, entry);
  $display("boot_soft_row: bank %0d ROW_MAP entries 0x%02x 0x%02x, source %s", bank, entry[0],
           entry[1], entry[0][5] ? "soft" : "fuse");
  if (!entry[0][5] || !entry[0][6] || entry[0][7] || int'(entry[0][4:0]) != row) begin
    tb_error($sformatf(
             "bank %0d entry 0 0x%02x is not a soft repair of row %0d", bank, entry[0], row));
  end

  // events crowd the repaired row on channel 1; the faulty physical row is never reached again
  watch_row(bank, row, watches);
  spare_watch = watch_word(bank, 1024 + 17, cycle, 1'b1);
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = channel == 1 ? 32 * row + 16 : -1;
  end
  boot_traffic(60_000, peak);
  check_unreached(watches, $sformatf("bank %0d physical row %0d", bank, row));
  if (watch_result(spare_watch) < 0) begin
    tb_error($sformatf("bank %0d spare row 0 never written after boot", bank));
  end
  if (pcs_model_stat(1, StatPackets) < 3) begin
    tb_error($sformatf("channel 1 sent %0d packets", pcs_model_stat(1, StatPackets)));
  end
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_soft_row: %0d fifo reports matched the model", popped);
endtask
