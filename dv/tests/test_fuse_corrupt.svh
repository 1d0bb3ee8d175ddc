// refused fuse records: bad check bits, a duplicate row, a blank kind, the all-one word; unused
// records and a row already held by a bad entry
task automatic test_fuse_corrupt();
  fuse_outcome_t outcome;
  logic [7:0] expected[NumBanks][2];
  int reasons[int];
  int refused_words[$];
  longint first_cause;
  longint seen = -1;
  longint late_clear = -1;
  longint start;
  longint length;
  int popped;
  int loaded;
  int refused;
  int unsigned data;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  fuse_bad_check(0, 0, FuseKindMap, 4, 3);
  fuse_map(0, 1, 6);
  fuse_map(1, 0, 9);
  fuse_map(1, 1, 9);
  fuse_blank(2, 1, 5);
  fuse_mark_bad(3, 0);
  fuse_map(3, 1, 0);
  fuse.set_record(fuse_word(4, 0), 16'hffff);
  fuse_bad_check(4, 1, FuseKindMap, 2, 8);
  fuse_bad_check(5, 0, FuseKindMap, 11, 0);
  fuse_map(5, 1, 11);
  fuse_map(6, 0, 0);
  fuse_mark_bad(6, 1);
  fuse_bad_check(7, 0, FuseKindBad, 0, 5);

  // the outcome worked by hand from the record rules
  for (int bank = 0; bank < NumBanks; bank++) begin
    expected[bank][0] = '0;
    expected[bank][1] = '0;
  end
  expected[0][1] = row_entry(1'b1, 1'b0, 1'b0, 6);
  expected[1][0] = row_entry(1'b1, 1'b0, 1'b0, 9);
  expected[3][0] = row_entry(1'b0, 1'b1, 1'b0, 0);
  expected[3][1] = row_entry(1'b1, 1'b0, 1'b0, 0);
  expected[5][1] = row_entry(1'b1, 1'b0, 1'b0, 11);
  expected[6][0] = row_entry(1'b1, 1'b0, 1'b0, 0);
  expected[6][1] = row_entry(1'b0, 1'b1, 1'b0, 0);
  reasons[fuse_word(0, 0)] = FuseErrCheck;
  reasons[fuse_word(1, 1)] = FuseErrDuplicate;
  reasons[fuse_word(2, 1)] = FuseErrCheck;
  reasons[fuse_word(4, 0)] = FuseErrCheck;
  reasons[fuse_word(4, 1)] = FuseErrCheck;
  reasons[fuse_word(5, 0)] = FuseErrCheck;
  reasons[fuse_word(7, 0)] = FuseErrCheck;

  apply_reset(4);
  predict_fuse_load(outcome, 1'b0);
  foreach (reasons[word]) begin
    pcs_model_expect_report(ClassFuse, word / 2, word, reasons[word]);
  end
  if (outcome.loaded != 7 || outcome.refused != reasons.size()) begin
    tb_error($sformatf("fuse prediction: %0d loaded, %0d refused, worked out 7 and %0d",
                       outcome.loaded, outcome.refused, reasons.size()));
  end
  foreach (expected[bank]) begin
    for (int spare = 0; spare < 2; spare++) begin
      if (expected[bank][spare] !== outcome.entry[bank][spare]) begin
        tb_error($sformatf("fuse prediction: bank %0d entry %0d 0x%02x, worked out 0x%02x", bank,
                           spare, outcome.entry[bank][spare], expected[bank][spare]));
      end
    end
  end

  // a threshold on the fuse class, written before the first word is answered
  wr(hdr("PCS_ERR_THRESH_BASE") + ClassFuse * hdr("PCS_ERR_THRESH_STRIDE"), 5);
  if (fuse.reads.size() != 0) begin
    tb_error("fuse word answered before the threshold was written");
  end

  // the fuse alarm is set within 16 cycles of the first refused word's acknowledge
  while (boot_done_cycle < 0) begin
    longint started = cycle;
    rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
    if (data[AlarmFuseBit] && seen < 0) begin
      seen = apb.last_done;
    end
    if (!data[AlarmFuseBit] && fuse.reads.size() > 0) begin
      late_clear = started;
    end
  end
  first_cause = fuse.reads.size() > 0 ? fuse.reads[0].answered : -1;
  $display("fuse_corrupt: word 0 answered at %0d, ALARM_STATUS.fuse first read set at %0d",
           first_cause - release_cycle, seen - release_cycle);
  if (seen < 0) begin
    tb_error("ALARM_STATUS never showed the fuse alarm during boot");
  end else if (late_clear >= first_cause + 16) begin
    tb_error($sformatf("ALARM_STATUS.fuse still clear in a read started %0d cycles after the refused word",
                       late_clear - first_cause));
  end
  wait_init();
  check_fuse_port(outcome);

  check_row_map(expected, "fuse_corrupt");
  check_boot_registers(7, reasons.size(), 1'b0, "fuse_corrupt");
  check_class_counts(1 << ClassFuse);
  rd(err_count_reg(ClassFuse), data);
  if (data != reasons.size()) begin
    tb_error($sformatf("ERR_COUNT[%0d] is %0d, expected %0d", ClassFuse, data, reasons.size()));
  end
  check_zero_counts(32'h07ff);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != (1 << AlarmFuseBit)) begin
    tb_error($sformatf("ALARM_STATUS 0x%08x, only the fuse alarm expected", data));
  end
  rd(hdr("PCS_ALARM_ENABLE_OFFSET"), data);
  if (!data[AlarmFuseBit]) begin
    tb_error($sformatf("ALARM_ENABLE 0x%08x, the fuse alarm is not enabled at reset", data));
  end
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), data);
  if (!data[hdr("PCS_IRQ_ALARM")] || !data[hdr("PCS_IRQ_THRESHOLD")] || !data[hdr("PCS_IRQ_FIFO")]) begin
    tb_error($sformatf("IRQ_STATUS 0x%08x, the alarm, threshold and fifo interrupts expected", data));
  end

  // fault_o never showed no fault from reset on, and clears with the alarm
  safety.stretch_after(release_cycle, 1'b0, start, length);
  if (start != release_cycle || length >= 0) begin
    tb_error($sformatf("fault_o fault stretch from %0d for %0d cycles, expected from %0d on",
                       start, length, release_cycle));
  end
  drain_fifo(popped, 1'b1);
  if (popped != reasons.size()) begin
    tb_error($sformatf("%0d fifo entries, expected %0d fuse reports", popped, reasons.size()));
  end
  clear_alarms();
  read_boot_fuse(loaded, refused);
  if (loaded != 7 || refused != reasons.size()) begin
    tb_error("BOOT_FUSE changed after the alarms were cleared");
  end
endtask
