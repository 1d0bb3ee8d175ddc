// a fuse macro that answers the first words and then goes silent while the strap is high: the load
// times out, the boot test runs on the records loaded before the timeout and repairs banks whose
// words were never read; a second boot after a reset, and after a reset in the unanswered word,
// times out at another word over another fault map

// rises of fuse_req_o with their address, from the start of a round
longint timeout_rise_cycle[$];
int timeout_rise_addr[$];
int timeout_watcher;

// ALARM_STATUS and IRQ_STATUS read in turn across the timeout
typedef struct {
  longint start;
  longint done;
  bit irq_register;
  int unsigned data;
} timeout_read_t;
timeout_read_t timeout_reads[$];

// one watcher per round: the one of the last round ends when the number moves on
task automatic timeout_port_watch();
  timeout_rise_cycle.delete();
  timeout_rise_addr.delete();
  timeout_watcher++;
  fork
    begin
      int own = timeout_watcher;
      bit last = 1'b0;
      while (own == timeout_watcher) begin
        @(negedge clk);
        if (rst_n === 1'b1 && fuse_req === 1'b1 && !last) begin
          timeout_rise_cycle.push_back(cycle);
          timeout_rise_addr.push_back(int'(fuse_addr));
        end
        last = rst_n === 1'b1 && fuse_req === 1'b1;
      end
    end
  join_none
endtask

// words 0 to silent requested once each in order from first on, none after
function automatic void check_port_rises(input int silent, input longint first, input longint last,
                                         input string what);
  int seen[$];
  foreach (timeout_rise_cycle[index]) begin
    if (timeout_rise_cycle[index] >= first && timeout_rise_cycle[index] < last) begin
      seen.push_back(timeout_rise_addr[index]);
    end
  end
  if (seen.size() != silent + 1) begin
    tb_error($sformatf("%s: fuse_req_o rose %0d times, expected %0d (words 0 to %0d)", what,
                       seen.size(), silent + 1, silent));
  end
  foreach (seen[index]) begin
    if (seen[index] != index) begin
      tb_error($sformatf("%s: request %0d at fuse_addr_o %0d, expected %0d", what, index,
                         seen[index], index));
    end
  end
endfunction

// a read of ALARM_STATUS or IRQ_STATUS bit against the cause: never set before it, set in every
// read that starts 16 cycles after it; the first read that shows it set
function automatic longint judge_bit(input bit irq_register, input int bit_index,
                                     input longint cause, input bit expected, input string name,
                                     input string what);
  longint first_set = -1;
  int clear_before = 0;
  foreach (timeout_reads[index]) begin
    timeout_read_t sample = timeout_reads[index];
    bit value = sample.data[bit_index];
    if (sample.irq_register != irq_register) begin
      continue;
    end
    if (value && first_set < 0) begin
      first_set = sample.done;
    end
    if (value && !expected) begin
      tb_error($sformatf("%s: %s set in a read done at %0d, the timeout at %0d must not set it",
                         what, name, sample.done, cause));
      return first_set;
    end
    if (value && sample.done + 2 < cause) begin
      tb_error($sformatf("%s: %s set in a read done at %0d, before the timeout at %0d", what,
                         name, sample.done, cause));
      return first_set;
    end
    if (!value && sample.done + 2 < cause) begin
      clear_before++;
    end
    if (!value && expected && sample.start > cause + 16) begin
      tb_error($sformatf("%s: %s still clear in a read started at %0d, the timeout is at %0d",
                         what, name, sample.start, cause));
      return first_set;
    end
  end
  if (clear_before == 0) begin
    tb_error($sformatf("%s: no read of %s before the timeout", what, name));
  end
  if (expected && first_set < 0) begin
    tb_error($sformatf("%s: %s never set after the timeout at %0d", what, name, cause));
  end
  return first_set;
endfunction

// boot with the strap high to boot_done_o: the fuse threshold written in the clear, BOOT_STATUS
// polled, and around the unanswered word the fuse alarm and the interrupts cleared, then read
// until after its timeout; with reset_in_wait, a reset 100 cycles into the unanswered word first
task automatic timeout_boot(input int silent, input int threshold, input int refused,
                            input bit reset_in_wait, input string what,
                            output fuse_outcome_t outcome);
  longint silent_request = -1;
  longint deadline;
  longint estimate;
  int unsigned data;

  boot_test = 1'b1;
  timeout_port_watch();
  apply_reset(4);
  if (reset_in_wait) begin
    longint aborted_release = release_cycle;
    while (fuse.requests <= silent && cycle < release_cycle + PhysWordsPerBank + 2000) begin
      @(negedge clk);
    end
    wait_cycles(100);
    if (fuse_req !== 1'b1 || int'(fuse_addr) != silent || fuse.timeouts != 0) begin
      tb_error($sformatf("%s: fuse_req_o %b at word %0d, %0d timeouts, 100 cycles into word %0d",
                         what, fuse_req, fuse_addr, fuse.timeouts, silent));
    end
    $display("%s: reset at %0d, 100 cycles into the unanswered word %0d", what,
             cycle - aborted_release, silent);
    apply_reset(4);
    check_port_rises(silent, aborted_release, release_cycle, {what, ", boot reset in the wait"});
  end
  @(negedge clk);
  predict_fuse_load(outcome, 1'b0);
  estimate = pcs_boot_cycles_estimate(RefWords);
  pcs_boot_print();

  wr(hdr("PCS_ERR_THRESH_BASE") + ClassFuse * hdr("PCS_ERR_THRESH_STRIDE"), threshold);
  if (fuse.first_request >= 0) begin
    tb_error($sformatf("%s: fuse load started before the threshold was written", what));
  end

  // clear and the answered words
  boot_samples.delete();
  deadline = release_cycle + PhysWordsPerBank + 2 * NumBanks * 64;
  while (silent_request < 0 && cycle < deadline) begin
    boot_sample_t sample;
    sample.start = cycle;
    read_boot_status(sample.phase, sample.test_run, sample.done_bit);
    sample.done = apb.last_done;
    boot_samples.push_back(sample);
    if (fuse.requests > silent) begin
      silent_request = fuse.request_cycle;
    end
  end
  if (silent_request < 0) begin
    tb_error($sformatf("%s: fuse word %0d never requested", what, silent));
    silent_request = cycle;
  end

  // refused words are counted and alarmed by now; the timeout alone must raise them again
  wait_until(silent_request + 24);
  rd(err_count_reg(ClassFuse), data);
  if (data != refused) begin
    tb_error($sformatf("%s: ERR_COUNT[%0d] %0d while word %0d waits, %0d refused words before it",
                       what, ClassFuse, data, silent, refused));
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != (refused > 0 ? 1 << AlarmFuseBit : 0)) begin
    tb_error($sformatf("%s: ALARM_STATUS 0x%02x while word %0d waits", what, data, silent));
  end
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), data);
  if (data[hdr("PCS_IRQ_THRESHOLD")]) begin
    tb_error($sformatf("%s: IRQ_STATUS 0x%02x, threshold reached before the timeout", what, data));
  end
  wr(hdr("PCS_ALARM_STATUS_OFFSET"), 1 << AlarmFuseBit);
  wr(hdr("PCS_IRQ_STATUS_OFFSET"), 32'hffff_ffff);
  timeout_reads.delete();
  while (cycle < silent_request + FuseTimeoutCycles + 48) begin
    boot_sample_t boot_sample;
    for (int irq_register = 0; irq_register < 2; irq_register++) begin
      timeout_read_t sample;
      sample.start = cycle;
      sample.irq_register = irq_register;
      if (irq_register) begin
        rd(hdr("PCS_IRQ_STATUS_OFFSET"), sample.data);
      end else begin
        rd(hdr("PCS_ALARM_STATUS_OFFSET"), sample.data);
      end
      sample.done = apb.last_done;
      timeout_reads.push_back(sample);
    end
    boot_sample.start = cycle;
    read_boot_status(boot_sample.phase, boot_sample.test_run, boot_sample.done_bit);
    boot_sample.done = apb.last_done;
    boot_samples.push_back(boot_sample);
  end

  // the boot test, read now and then
  deadline = release_cycle + estimate + pcs_boot_cycles_tolerance() + 2000;
  forever begin
    boot_sample_t sample;
    sample.start = cycle;
    read_boot_status(sample.phase, sample.test_run, sample.done_bit);
    sample.done = apb.last_done;
    boot_samples.push_back(sample);
    if (sample.done_bit) begin
      break;
    end
    if (cycle > deadline || (boot_done_cycle >= 0 && cycle > boot_done_cycle + 16)) begin
      tb_error($sformatf("%s: BOOT_STATUS phase %0d, done 0 at %0d, boot_done_o from %0d", what,
                         sample.phase, cycle - release_cycle, boot_done_cycle - release_cycle));
      break;
    end
    wait_cycles(boot_done_cycle >= 0 ? 0 : 200);
  end
  wait_init(estimate + pcs_boot_cycles_tolerance());
  check_boot_phases();
  check_fuse_port(outcome);
  $display("%s: word %0d requested at %0d, dropped at %0d, boot done at %0d (model %0d)", what,
           silent, silent_request - release_cycle, fuse.timeout_cycle - release_cycle,
           boot_done_cycle - release_cycle, estimate);
  if (fuse.timeout_cycle - silent_request != FuseTimeoutCycles) begin
    tb_error($sformatf("%s: fuse request dropped %0d cycles after it rose, expected %0d", what,
                       fuse.timeout_cycle - silent_request, FuseTimeoutCycles));
  end
endtask

// fifo entries against the model; the fuse entries in word order with their reasons, the timeout
// last
task automatic timeout_fifo(input int words[$], input int reasons[$], input string what);
  int unsigned head;
  int unsigned lost;
  int fuse_seen = 0;
  int popped = 0;
  forever begin
    int entry_class;
    int memory;
    int addr;
    int syndrome;
    rd(hdr("PCS_FIFO_HEAD_OFFSET"), head);
    if (!get_field(head, "PCS_FIFO_HEAD_VALID", 1)) begin
      break;
    end
    entry_class = get_field(head, "PCS_FIFO_HEAD_CLASS");
    memory = get_field(head, "PCS_FIFO_HEAD_MEMORY");
    addr = get_field(head, "PCS_FIFO_HEAD_ADDR");
    syndrome = get_field(head, "PCS_FIFO_HEAD_SYNDROME");
    if (!pcs_model_report_take(entry_class, memory, addr, syndrome)) begin
      tb_error($sformatf("%s: unexpected fifo report: class %0d memory %0d word %0d syndrome 0x%02x",
                         what, entry_class, memory, addr, syndrome));
    end
    if (entry_class == ClassFuse) begin
      if (fuse_seen >= words.size() || addr != words[fuse_seen] ||
          syndrome != reasons[fuse_seen] || memory != addr / 2) begin
        tb_error($sformatf("%s: fuse report %0d is memory %0d word %0d reason %0d", what,
                           fuse_seen, memory, addr, syndrome));
      end
      fuse_seen++;
    end
    wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
    wait_cycles(4);
    popped++;
    if (popped > 64) begin
      tb_error("fifo does not empty");
      break;
    end
  end
  rd(hdr("PCS_FIFO_LOST_OFFSET"), lost);
  $display("%s: %0d fifo reports, %0d of them fuse reports, %0d lost", what, popped, fuse_seen,
           lost);
  if (fuse_seen != words.size() || lost != 0 || pcs_model_report_count() != 0) begin
    tb_error($sformatf("%s: %0d fuse reports of %0d, %0d lost, %0d expected reports missing", what,
                       fuse_seen, words.size(), lost, pcs_model_report_count()));
  end
endtask

// the hand-worked table against the model and the design
task automatic check_timeout_table(input logic [7:0] expected[NumBanks][2], input string what);
  for (int bank = 0; bank < NumBanks; bank++) begin
    for (int spare = 0; spare < 2; spare++) begin
      if (pcs_boot_entry(bank, spare) != int'(expected[bank][spare])) begin
        tb_error($sformatf("%s: model entry %0d of bank %0d 0x%02x, worked out 0x%02x", what,
                           spare, bank, pcs_boot_entry(bank, spare), expected[bank][spare]));
      end
    end
  end
  check_row_map(expected, what);
endtask

// everything after boot_done_o that does not depend on the round
task automatic check_timeout_outcome(input int threshold, input int loaded, input int refused,
                                     input int words[$], input int reasons[$], input string what);
  int unsigned data;
  int fuse_errors = refused + 1;
  longint alarm_seen;
  longint irq_seen;
  longint threshold_seen;
  string threshold_text;
  if (pcs_boot_value(BootFuseLoaded) != loaded || pcs_boot_value(BootFuseRefused) != refused ||
      pcs_boot_value(BootFuseErrors) != fuse_errors || !pcs_boot_value(BootTestRun)) begin
    tb_error($sformatf("%s: model loads %0d, refuses %0d, %0d fuse errors, boot test %0d", what,
                       pcs_boot_value(BootFuseLoaded), pcs_boot_value(BootFuseRefused),
                       pcs_boot_value(BootFuseErrors), pcs_boot_value(BootTestRun)));
  end
  pcs_boot_expect_reports();
  wait_cycles(300);
  check_boot_outcome(what);
  rd(BootRetired1Offset, data);
  if (data != pcs_boot_value(BootRetired1Reg)) begin
    tb_error($sformatf("%s: BOOT_RETIRED1 0x%08x, model 0x%08x", what, data,
                       pcs_boot_value(BootRetired1Reg)));
  end
  check_boot_registers(loaded, refused, 1'b1, what);

  // the timeout counted once, the threshold reached only when it equals the fuse errors
  rd(err_count_reg(ClassFuse), data);
  if (data != fuse_errors) begin
    tb_error($sformatf("%s: ERR_COUNT[%0d] %0d, expected %0d", what, ClassFuse, data, fuse_errors));
  end
  check_class_counts(32'h0fff);
  alarm_seen = judge_bit(1'b0, AlarmFuseBit, fuse.timeout_cycle, 1'b1, "ALARM_STATUS.fuse", what);
  irq_seen = judge_bit(1'b1, hdr("PCS_IRQ_ALARM"), fuse.timeout_cycle, 1'b1, "IRQ_STATUS.alarm",
                       what);
  threshold_seen = judge_bit(1'b1, hdr("PCS_IRQ_THRESHOLD"), fuse.timeout_cycle,
                             threshold == fuse_errors, "IRQ_STATUS.threshold", what);
  threshold_text = "never";
  if (threshold_seen >= 0) begin
    threshold_text = $sformatf("+%0d", threshold_seen - fuse.timeout_cycle);
  end
  $display("%s: after the timeout at %0d, first reads set: fuse alarm +%0d, alarm interrupt +%0d, threshold interrupt %s",
           what, fuse.timeout_cycle - release_cycle, alarm_seen - fuse.timeout_cycle,
           irq_seen - fuse.timeout_cycle, threshold_text);
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), data);
  if (data[hdr("PCS_IRQ_THRESHOLD")] != (threshold == fuse_errors)) begin
    tb_error($sformatf("%s: IRQ_STATUS 0x%02x after boot with the threshold %0d and %0d fuse errors",
                       what, data, threshold, fuse_errors));
  end
  timeout_fifo(words, reasons, what);
endtask

task automatic test_fuse_timeout_boot();
  fuse_outcome_t outcome;
  logic [7:0] expected[NumBanks][2];
  int peak[NumChannels];
  int watches[$];
  int spare_reads[$];
  int words[$];
  int reasons[$];
  int popped;
  longint round_start;
  string what;

  init_roles();
  for (int round = 0; round < 2; round++) begin
    int silent = round == 0 ? 9 : 3;
    int threshold;
    int loaded;
    int refused;

    @(negedge clk);
    what = $sformatf("fuse_timeout_boot round %0d", round);
    fuse_defaults();
    fuse.latency_min = 1;
    fuse.latency_max = 6;
    for (int bank = 0; bank < NumBanks; bank++) begin
      pcs_sram_fault_pkg::sram_clear_faults(bank);
      expected[bank][0] = '0;
      expected[bank][1] = '0;
    end
    pcs_boot_clear_faults();
    words.delete();
    reasons.delete();
    watches.delete();
    spare_reads.delete();
    for (int channel = 0; channel < NumChannels; channel++) begin
      peak[channel] = -1;
    end

    if (round == 0) begin
      // bank 0: row 6 fused to spare 1 over a stuck physical row, kept
      fuse_map(0, 1, 6);
      boot_row_stuck(0, 6, 1'b0);
      expected[0][1] = row_entry(1'b1, 1'b0, 1'b0, 6);
      // bank 1: spare 0 fused bad, spare 1 blank and refused: stuck row 20 takes spare 1
      fuse_mark_bad(1, 0);
      fuse_blank(1, 1, 13);
      boot_row_stuck(1, 20, 1'b1);
      expected[1][0] = row_entry(1'b0, 1'b1, 1'b0, 0);
      expected[1][1] = row_entry(1'b1, 1'b0, 1'b1, 20);
      // bank 2: row 11, unwritable, fused to spare 0, which has a stuck cell, and a refused record
      // on spare 1: spare 0 is marked bad and row 11 moves to spare 1 by soft repair
      fuse_map(2, 0, 11);
      boot_word_stuck(2, 1024 + 5, 40, 1'b0);
      boot_row_unwritable(2, 11);
      fuse_bad_check(2, 1, FuseKindMap, 25, 3);
      expected[2][0] = row_entry(1'b0, 1'b1, 1'b0, 11);
      expected[2][1] = row_entry(1'b1, 1'b0, 1'b1, 11);
      // bank 3: row 2 in both records, the second refused as a duplicate
      fuse_map(3, 0, 2);
      fuse_map(3, 1, 2);
      boot_row_stuck(3, 2, 1'b1);
      expected[3][0] = row_entry(1'b1, 1'b0, 1'b0, 2);
      // bank 4: row 14 fused by the last word answered; its spare 1 word times out, and stuck row
      // 27 takes spare 1 by soft repair
      fuse_map(4, 0, 14);
      boot_row_stuck(4, 14, 1'b1);
      boot_row_stuck(4, 27, 1'b0);
      expected[4][0] = row_entry(1'b1, 1'b0, 1'b0, 14);
      expected[4][1] = row_entry(1'b1, 1'b0, 1'b1, 27);
      // never read: bank 6 row 3 and bank 7 rows 8 and 30, soft-repaired; loaded, the bank 7
      // records would leave one spare and retire the bank
      fuse_map(6, 0, 3);
      boot_row_stuck(6, 3, 1'b1);
      expected[6][0] = row_entry(1'b1, 1'b0, 1'b1, 3);
      fuse_map(7, 0, 8);
      fuse_mark_bad(7, 1);
      boot_row_stuck(7, 8, 1'b0);
      boot_row_unwritable(7, 30);
      expected[7][0] = row_entry(1'b1, 1'b0, 1'b1, 8);
      expected[7][1] = row_entry(1'b1, 1'b0, 1'b1, 30);
      words = '{3, 5, 7, 9};
      reasons = '{FuseErrCheck, FuseErrCheck, FuseErrDuplicate, FuseErrTimeout};
      loaded = 5;
      refused = 3;
      threshold = 4;
    end else begin
      // bank 0: row 17 fused to spare 0 over a stuck physical row, spare 1 fused bad; a stuck word
      // in row 5 finds no spare and goes to the CAM
      fuse_map(0, 0, 17);
      fuse_mark_bad(0, 1);
      boot_row_stuck(0, 17, 1'b1);
      boot_word_stuck(0, 5 * 32 + 7, 12, 1'b1);
      expected[0][0] = row_entry(1'b1, 1'b0, 1'b0, 17);
      expected[0][1] = row_entry(1'b0, 1'b1, 1'b0, 0);
      // bank 1: spare 0 refused, spare 1 times out
      fuse_bad_check(1, 0, FuseKindMap, 4, 7);
      // never read: bank 2 row 9 soft-repaired, bank 5 with three rows retired with an empty table
      fuse_map(2, 0, 9);
      boot_row_stuck(2, 9, 1'b0);
      expected[2][0] = row_entry(1'b1, 1'b0, 1'b1, 9);
      fuse_map(5, 0, 1);
      fuse_map(5, 1, 2);
      boot_row_stuck(5, 1, 1'b1);
      boot_row_stuck(5, 2, 1'b0);
      boot_row_unwritable(5, 30);
      words = '{2, 3};
      reasons = '{FuseErrCheck, FuseErrTimeout};
      loaded = 2;
      refused = 1;
      threshold = 3;
    end
    fuse.silent_from = silent;

    // the boot, then its outcome by hand and from the model
    round_start = cycle;
    timeout_boot(silent, threshold, refused, round == 1, what, outcome);
    if (!outcome.timed_out || outcome.words_read != silent || outcome.loaded != loaded ||
        outcome.refused != refused) begin
      tb_error($sformatf("%s: fuse prediction: timeout %0d after %0d words, %0d loaded, %0d refused",
                         what, outcome.timed_out, outcome.words_read, outcome.loaded,
                         outcome.refused));
    end
    if (fuse.requests != silent + 1 || fuse.timeout_addr != silent) begin
      tb_error($sformatf("%s: %0d fuse words requested, timeout at word %0d", what, fuse.requests,
                         fuse.timeout_addr));
    end
    check_timeout_table(expected, what);
    if (round == 0) begin
      if (pcs_boot_value(BootSoftRows) != 6 || pcs_boot_value(BootCamBanks) != 0 ||
          pcs_boot_value(BootRetiredBanks) != 0) begin
        tb_error($sformatf("%s: model repairs %0d rows, %0d banks from the CAM, retires %0d", what,
                           pcs_boot_value(BootSoftRows), pcs_boot_value(BootCamBanks),
                           pcs_boot_value(BootRetiredBanks)));
      end
    end else begin
      if (pcs_boot_value(BootSoftRows) != 1 || pcs_boot_value(BootCamBanks) != 1 ||
          pcs_boot_value(BootRetiredBanks) != 1 || !pcs_boot_retired(5) ||
          pcs_boot_cam(0) != 5 * 32 + 7 || pcs_boot_cam(1) >= 0) begin
        tb_error($sformatf("%s: model repairs %0d rows, %0d banks from the CAM, retires %0d", what,
                           pcs_boot_value(BootSoftRows), pcs_boot_value(BootCamBanks),
                           pcs_boot_value(BootRetiredBanks)));
      end
    end
    check_timeout_outcome(threshold, loaded, refused, words, reasons, what);

    // rows out of service never reached after boot, spare rows in use read
    if (round == 0) begin
      watch_row(0, 6, watches);
      watch_row(1, 20, watches);
      watch_row(1, SpareRowBase, watches);
      watch_row(2, 11, watches);
      watch_row(2, SpareRowBase, watches);
      watch_row(3, 2, watches);
      watch_row(4, 14, watches);
      watch_row(4, 27, watches);
      watch_row(6, 3, watches);
      watch_row(7, 8, watches);
      watch_row(7, 30, watches);
      spare_reads.push_back(watch_word(0, 32 * (SpareRowBase + 1) + 3, cycle, 1'b0));
      spare_reads.push_back(watch_word(1, 32 * (SpareRowBase + 1) + 9, cycle, 1'b0));
      spare_reads.push_back(watch_word(2, 32 * (SpareRowBase + 1) + 12, cycle, 1'b0));
      spare_reads.push_back(watch_word(3, 32 * SpareRowBase + 30, cycle, 1'b0));
      spare_reads.push_back(watch_word(4, 32 * SpareRowBase + 1, cycle, 1'b0));
      spare_reads.push_back(watch_word(4, 32 * (SpareRowBase + 1) + 17, cycle, 1'b0));
      spare_reads.push_back(watch_word(6, 32 * SpareRowBase + 20, cycle, 1'b0));
      spare_reads.push_back(watch_word(7, 32 * SpareRowBase + 6, cycle, 1'b0));
      spare_reads.push_back(watch_word(7, 32 * (SpareRowBase + 1) + 27, cycle, 1'b0));
      peak[1] = 32 * 11 + 8;
      peak[2] = 32 * 27 + 8;
      peak[3] = 32 * 3 + 8;
    end else begin
      watch_row(0, 17, watches);
      watch_row(0, SpareRowBase + 1, watches);
      watches.push_back(watch_word(0, 5 * 32 + 7, cycle, 1'b0));
      watches.push_back(watch_word(0, 5 * 32 + 7, cycle, 1'b1));
      watch_row(2, 9, watches);
      watch_row(5, 1, watches);
      watch_row(5, 14, watches);
      watch_row(5, SpareRowBase, watches);
      spare_reads.push_back(watch_word(0, 32 * SpareRowBase + 4, cycle, 1'b0));
      spare_reads.push_back(watch_word(2, 32 * SpareRowBase + 15, cycle, 1'b0));
      peak[1] = 32 * 9 + 8;
    end
    boot_traffic(60_000, peak);
    check_unreached(watches, {what, ": a row or word out of service after boot"});
    foreach (spare_reads[index]) begin
      if (watch_result(spare_reads[index]) < 0) begin
        tb_error($sformatf("%s: spare row in use never read after boot (watch %0d)", what, index));
      end
    end
    check_class_counts(32'h0fff);
    drain_fifo(popped);

    // no fuse request after the timeout, through the traffic
    check_port_rises(silent, release_cycle, cycle + 1, what);
    $display("%s: %0d fuse requests, timeout at word %0d, %0d cycles", what, fuse.requests,
             fuse.timeout_addr, cycle - round_start);
  end
  timeout_watcher++;
endtask
