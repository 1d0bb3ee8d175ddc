// fused row repairs on the spare banks, strap low, in rotation: the runtime march reaches the spare
// rows in use through the logical rows; a faulty word in a used spare row goes to the CAM, a whole
// faulty spare row retires its bank, and the row table stays as boot left it
task automatic test_boot_rotation();
  int cam_bank = NumBanks - 2;
  int cam_row = 6;
  int cam_column = 9;
  int retire_bank = NumBanks - 1;
  int retire_row = 13;
  int cam_word = 32 * cam_row + cam_column;
  int retire_first;
  int retire_words;
  int watches[$];
  int spare_watch;
  int peak[NumChannels];
  int now;
  int owner_now;
  int popped;
  int entries[$];
  int free;
  int expected_cam[$];
  bit seen;
  longint reset_program_cycles;
  longint deadline;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  fuse_map(cam_bank, 0, cam_row);
  boot_row_stuck(cam_bank, cam_row, 1'b1);
  boot_word_stuck(cam_bank, 1024 + cam_column, 12, 1'b1);
  fuse_map(retire_bank, 1, retire_row);
  boot_row_stuck(retire_bank, retire_row, 1'b0);
  boot_row_stuck(retire_bank, SpareRowBase + 1, 1'b1);
  boot_with_strap(1'b0, "boot_rotation");
  pcs_boot_expect_reports();
  pcs_model_cam_open(1);
  check_boot_outcome("boot_rotation", 1'b0);
  watch_row(cam_bank, cam_row, watches);
  watch_row(retire_bank, retire_row, watches);
  spare_watch = watch_word(cam_bank, 1024 + cam_column, cycle, 1'b0);

  // the first tests of the spares run the reset program through their tables
  model_reset_program(reset_program_cycles);
  pcs_march_clear_faults();
  pcs_march_clear_repairs();
  void'(pcs_march_add_fault(MarchRowStuck, 32 * cam_row, 0, 32 * cam_row, 0, 0, 1, 0));
  void'(pcs_march_add_fault(MarchStuckAt, 1024 + cam_column, 12, 1024 + cam_column, 12, 0, 1, 0));
  pcs_march_row_entry(0, pcs_boot_entry(cam_bank, 0));
  if (pcs_march_run() != 0 || pcs_march_first_fail() != cam_word ||
      pcs_march_fail_total() != 1) begin
    tb_error($sformatf(
             "model: bank %0d test fails first at %0d with %0d words",
             cam_bank,
             pcs_march_first_fail(),
             pcs_march_fail_total()
             ));
  end
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), cam_bank, pcs_march_first_fail(), -1);
  pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), cam_bank, cam_word, -1);
  expected_cam.push_back(cam_bank * 1024 + cam_word);
  pcs_march_clear_faults();
  pcs_march_clear_repairs();
  void'(pcs_march_add_fault(MarchRowStuck, 32 * retire_row, 0, 32 * retire_row, 0, 0, 0, 0));
  void'(pcs_march_add_fault(
      MarchRowStuck, 32 * (SpareRowBase + 1), 0, 32 * (SpareRowBase + 1), 0, 0, 1, 0
  ));
  pcs_march_row_entry(1, pcs_boot_entry(retire_bank, 1));
  void'(pcs_march_run());
  retire_first = pcs_march_first_fail();
  retire_words = pcs_march_fail_total();
  if (retire_first != 32 * retire_row || retire_words != 32) begin
    tb_error($sformatf(
             "model: bank %0d test fails first at %0d with %0d words",
             retire_bank,
             retire_first,
             retire_words
             ));
  end
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), retire_bank, retire_first, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), retire_bank, 0, -1);
  pcs_march_clear_faults();
  pcs_march_clear_repairs();
  $display("boot_rotation: model: bank %0d fails at word %0d and is repaired", cam_bank, cam_word);
  $display("boot_rotation: model: bank %0d fails on %0d words from %0d and is retired",
           retire_bank, retire_words, retire_first);

  // traffic and a short program for the retest and every later test
  program_short_march();
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = -1;
  end
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.set_mode(channel, ModeBurst, 300);
  end
  begin_slots(cycle + 20, 8000, 1'b0, 200);
  axis.always_ready();

  wait_role(retire_bank, hdr("PCS_ROLE_RETIRED"), reset_program_cycles + 20_000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d with a faulty spare row in use was not retired", retire_bank));
  end
  wait_count(hdr("PCS_CLASS_REPAIR"), 1, 20_000, seen);
  if (!seen) begin
    tb_error($sformatf(
             "bank %0d with a faulty word in a spare row in use was not repaired", cam_bank));
  end
  read_cam(entries, free);
  if (entries.size() != 1 || entries[0] != expected_cam[0]) begin
    tb_error($sformatf(
             "CAM holds %0d entries after the runtime tests, first %0d",
             entries.size(),
             entries.size() ? entries[0] : -1
             ));
  end
  if (watch_result(spare_watch) < 0) begin
    tb_error($sformatf("the runtime march never read spare row 0 of bank %0d", cam_bank));
  end

  // the repaired bank enters service; events on its mapped row and its CAM word
  deadline = cycle + 60_000;
  do begin
    bank_role(cam_bank, now, owner_now);
    if (now > 1) begin
      wait_cycles(200);
    end
  end while (now > 1 && cycle < deadline);
  if (now > 1) begin
    tb_error($sformatf("bank %0d never entered service after its retest (role %0d)", cam_bank, now
             ));
  end else begin
    $display("boot_rotation: bank %0d in service for channel %0d at %0d", cam_bank, owner_now,
             cycle);
    tdc.peak_word[owner_now]   = cam_word;
    tdc.peak_spread[owner_now] = 8;
    row_hits(owner_now, cam_row, 640, 40);
  end
  wait_cycles(30_000);
  flush();
  check_counters();
  check_unreached(watches, "a faulty physical row under a fused repair");
  check_boot_outcome("boot_rotation after rotation", 1'b0, 1'b1);
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_rotation: %0d fifo reports matched the model", popped);
endtask
