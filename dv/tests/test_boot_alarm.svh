// alarm latency of the boot-time causes: fuse check failures, fuse timeouts, boot-test compare
// failures and retirements at boot. fault_o holds the fault code until boot is done, so each
// cause is timed at irq_o with only its alarm bit and the alarm interrupt enabled, fault_o is
// timed against irq_o on the forced fault after boot, and a cause in the last cycles of boot is
// also checked at fault_o through the end of boot
localparam int BootAlarmBudget = 16;
localparam int BootAlarmWait = 64;

string boot_alarm_causes[$];
int boot_alarm_count[string];
longint boot_alarm_low[string];
longint boot_alarm_high[string];
longint boot_alarm_end_bound[string];
int boot_alarm_misses[string];

// fault_o rise minus irq_o rise for one alarm bit set after boot
longint boot_alarm_offset;

function automatic void boot_alarm_note(string what);
  if (!boot_alarm_count.exists(what)) begin
    boot_alarm_causes.push_back(what);
    boot_alarm_count[what] = 0;
    boot_alarm_low[what] = -1;
    boot_alarm_high[what] = -1;
    boot_alarm_end_bound[what] = -1;
    boot_alarm_misses[what] = 0;
  end
endfunction

// first cycle at or after the cause with irq_o high, which must be low in the cycle before it
task automatic boot_alarm_irq(input longint cause, input string what, output longint latency);
  longint start;
  longint length;
  longint at_pin;
  latency = -1;
  boot_alarm_note(what);
  if (cause < 0) begin
    tb_error($sformatf("%s: no cause seen", what));
    boot_alarm_misses[what]++;
    return;
  end
  safety.stretch_after(cause - 1, 1'b1, start, length);
  if (start == cause - 1) begin
    tb_error($sformatf("%s: irq_o already high before the cause in cycle %0d", what, cause));
    boot_alarm_misses[what]++;
    return;
  end
  while (cycle <= cause + BootAlarmWait && start < 0) begin
    @(negedge clk);
    safety.stretch_after(cause, 1'b1, start, length);
  end
  if (start < 0) begin
    tb_error($sformatf(
             "%s: irq_o did not rise within %0d cycles of the cause in cycle %0d",
             what,
             BootAlarmWait,
             cause
             ));
    boot_alarm_misses[what]++;
    return;
  end
  latency = start - cause;
  at_pin  = latency + boot_alarm_offset;
  $display("boot_alarm: %s in cycle %0d, irq_o after %0d cycles, fault_o after %0d", what,
           cause - release_cycle, latency, at_pin);
  boot_alarm_count[what]++;
  if (boot_alarm_low[what] < 0 || at_pin < boot_alarm_low[what]) begin
    boot_alarm_low[what] = at_pin;
  end
  if (at_pin > boot_alarm_high[what]) begin
    boot_alarm_high[what] = at_pin;
  end
  if (at_pin > BootAlarmBudget) begin
    tb_error($sformatf(
             "%s: the alarm reaches fault_o %0d cycles after its cause, budget %0d",
             what,
             at_pin,
             BootAlarmBudget
             ));
    boot_alarm_misses[what]++;
  end
endtask

// the fault code held at fault_o from a cause in the last cycles of boot until boot is done and
// after, which bounds the alarm's latency at the pin by the boot_done_o rise when that comes within
// the budget; a later rise leaves only the hold checked
task automatic boot_alarm_end(input longint cause, input string what);
  longint clear_at;
  longint bound;
  boot_alarm_note(what);
  while (boot_done_cycle < 0) begin
    @(negedge clk);
  end
  wait_cycles(BootAlarmWait);
  clear_at = safety.ok_from(cause);
  bound = boot_done_cycle - cause;
  $display("boot_alarm: %s in cycle %0d, boot_done_o %0d cycles later, fault_o %s", what,
           cause - release_cycle, bound, clear_at < 0 ? "held the fault code" : $sformatf
           ("showed no fault in cycle %0d", clear_at - release_cycle));
  if (clear_at >= 0) begin
    tb_error($sformatf(
             "%s: fault_o showed no fault %0d cycles after the cause, its alarm enabled",
             what,
             clear_at - cause
             ));
    boot_alarm_misses[what]++;
  end else if (bound > boot_alarm_end_bound[what]) begin
    boot_alarm_end_bound[what] = bound;
  end
endtask

task automatic boot_alarm_rearm(input int unsigned alarm_enable);
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), alarm_enable);
  wr(hdr("PCS_ALARM_STATUS_OFFSET"), 32'hffff_ffff);
  wr(hdr("PCS_IRQ_STATUS_OFFSET"), 32'hffff_ffff);
  wait_cycles(2);
  if (irq !== 1'b0) begin
    tb_error("irq_o still high after the interrupt bits were cleared");
  end
endtask

task automatic boot_alarm_reset(input bit strap, input int unsigned alarm_enable);
  boot_test = strap;
  apply_reset(4);
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 1 << hdr("PCS_IRQ_ALARM"));
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), alarm_enable);
endtask

// fault_o against irq_o on the forced fault, with the write that sets it as the cause
task automatic boot_alarm_calibrate();
  longint cause;
  longint fault_latency;
  longint start;
  longint length;
  clear_alarms();
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), 1 << hdr("PCS_ALARM_FORCED"));
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 1 << hdr("PCS_IRQ_ALARM"));
  wr(hdr("PCS_FAULT_FORCE_OFFSET"), 1);
  cause = apb.last_done;
  safety.alarm_latency(cause, "forced fault", fault_latency);
  wait_cycles(BootAlarmWait);
  safety.stretch_after(cause, 1'b1, start, length);
  if (start < 0 || fault_latency < 0) begin
    tb_error("the forced fault reached neither fault_o nor irq_o");
    boot_alarm_offset = 0;
  end else begin
    boot_alarm_offset = fault_latency - (start - cause);
  end
  $display("boot_alarm: forced fault, fault_o after %0d cycles, irq_o after %0d, offset %0d",
           fault_latency, start - cause, boot_alarm_offset);
  wr(hdr("PCS_FAULT_FORCE_OFFSET"), 0);
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 0);
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), hdr("PCS_ALARM_ENABLE_RESET"));
  clear_alarms();
endtask

// fuse records with a failing check at the given words, or a macro silent from one word, with a
// latency that ends the load after the reference clear so that the last word is the last cause
task automatic boot_alarm_fuse(input int bad_words[$], input int silent, input int latency);
  fuse_outcome_t outcome;
  int fuse_bit = hdr("PCS_ALARM_FUSE");
  int last_word = 2 * NumBanks - 1;
  string what = silent >= 0 ? "fuse timeout" : "fuse check failure";
  int popped;
  longint measured;
  int unsigned data;

  @(negedge clk);
  fuse_defaults();
  fuse.latency_min = latency;
  fuse.latency_max = latency;
  for (int bank = 0; bank < NumBanks; bank++) begin
    pcs_sram_fault_pkg::sram_clear_faults(bank);
  end
  pcs_boot_clear_faults();
  foreach (bad_words[index]) begin
    fuse_bad_check(bad_words[index] / 2, bad_words[index] % 2, FuseKindMap, bad_words[index] % 32,
                   index % 9);
  end
  fuse.silent_from = silent;

  boot_alarm_reset(1'b0, 1 << fuse_bit);
  predict_fuse_load(outcome, 1'b1);
  foreach (bad_words[index]) begin
    longint cause;
    while (fuse.reads.size() <= bad_words[index] && boot_done_cycle < 0) begin
      @(negedge clk);
    end
    cause = fuse.reads.size() > bad_words[index] ? fuse.reads[bad_words[index]].answered : -1;
    boot_alarm_irq(cause, what, measured);
    if (bad_words[index] == last_word) begin
      boot_alarm_end(cause, what);
    end else begin
      boot_alarm_rearm(1 << fuse_bit);
    end
  end
  if (silent >= 0) begin
    longint cause;
    while (fuse.timeout_cycle < 0 && boot_done_cycle < 0) begin
      @(negedge clk);
    end
    // the request is dropped in the cycle after the 256th cycle without an acknowledge
    cause = fuse.timeout_cycle >= 0 ? fuse.timeout_cycle - 1 : -1;
    boot_alarm_irq(cause, what, measured);
    if (silent == last_word) begin
      boot_alarm_end(cause, what);
    end
  end

  wait_init();
  check_fuse_port(outcome);
  check_boot_registers(outcome.loaded, outcome.refused, 1'b0, what);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != (1 << fuse_bit) || !safety.shows_fault()) begin
    tb_error($sformatf(
             "%s: ALARM_STATUS 0x%03x after boot, fault_o %s",
             what,
             data,
             safety.shows_fault() ? "shows fault" : "shows no fault"
             ));
  end
  drain_fifo(popped, 1'b1);
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 0);
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), hdr("PCS_ALARM_ENABLE_RESET"));
  clear_alarms();
endtask

// the last bank fails its first test on a stuck cell of the spare row that its fuse record maps,
// the spare is marked bad, the word goes to the CAM, and the retest reaches the stuck physical
// row, so the bank is retired when its retest ends, the last test of the boot
task automatic boot_alarm_retire();
  int bank = NumBanks - 1;
  int row = 13;
  int column = 5;
  int march_bit = hdr("PCS_ALARM_MARCH_FAIL");
  int retire_bit = hdr("PCS_ALARM_RETIRE");
  int spare_watch;
  int row_watch;
  longint first_fail;
  longint retest_fail;
  longint last_access = -1;
  longint measured;
  longint estimate;
  int popped;
  int unsigned data;

  @(negedge clk);
  fuse_defaults();
  fuse.latency_min = 1;
  fuse.latency_max = 4;
  for (int index = 0; index < NumBanks; index++) begin
    pcs_sram_fault_pkg::sram_clear_faults(index);
  end
  pcs_boot_clear_faults();
  fuse_map(bank, 0, row);
  fuse_mark_bad(bank, 1);
  boot_word_stuck(bank, 32 * SpareRowBase + column, 17, 1'b1);
  boot_row_stuck(bank, row, 1'b1);

  boot_alarm_reset(1'b1, 1 << march_bit);
  @(negedge clk);
  estimate = pcs_boot_cycles_estimate(RefWords);
  pcs_boot_print();
  pcs_boot_expect_reports();
  if (pcs_boot_value(
          BootRetiredBanks
      ) != 1 || pcs_boot_value(
          BootRetests
      ) != 1 || pcs_boot_retired(
          bank
      ) != 1) begin
    tb_error($sformatf(
             "model: %0d retired, %0d retests, bank %0d retired %0d",
             pcs_boot_value(
                 BootRetiredBanks
             ),
             pcs_boot_value(
                 BootRetests
             ),
             bank,
             pcs_boot_retired(
                 bank
             )
             ));
  end
  trace_start(bank, 0, 32 * (SpareRowBase + 2) - 1);
  spare_watch = watch_word(bank, 32 * SpareRowBase + column, cycle);
  row_watch   = watch_word(bank, 32 * row, cycle);

  // first test: the stuck spare cell, read back in the cycle after its read
  while (watch_hit[spare_watch] < 0 && boot_done_cycle < 0) begin
    @(negedge clk);
  end
  first_fail = watch_result(spare_watch);
  boot_alarm_irq(first_fail < 0 ? -1 : first_fail + 1, "boot-test compare failure", measured);
  boot_alarm_rearm(1 << march_bit);

  // retest: the stuck physical row, never read before
  while (watch_hit[row_watch] < 0 && boot_done_cycle < 0) begin
    @(negedge clk);
  end
  retest_fail = watch_result(row_watch);
  boot_alarm_irq(retest_fail < 0 ? -1 : retest_fail + 1, "boot-test compare failure", measured);
  boot_alarm_rearm(1 << retire_bit);

  // retirement: decided once the retest has ended, so its last access bounds the decision
  while (boot_done_cycle < 0) begin
    @(negedge clk);
  end
  trace_stop();
  foreach (trace[index]) begin
    if (trace[index].at > last_access) begin
      last_access = trace[index].at;
    end
  end
  $display("boot_alarm: bank %0d failed at %0d and in its retest at %0d, last access at %0d", bank,
           first_fail - release_cycle, retest_fail - release_cycle, last_access - release_cycle);
  boot_alarm_irq(last_access < 0 ? -1 : last_access + 1, "retirement at boot", measured);
  boot_alarm_end(last_access + 1, "retirement at boot");

  wait_init(estimate + pcs_boot_cycles_tolerance());
  check_boot_outcome("boot_alarm", 1'b1, 1'b1);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != (1 << retire_bit) || !safety.shows_fault()) begin
    tb_error($sformatf(
             "retirement: ALARM_STATUS 0x%03x after boot, fault_o %s",
             data,
             safety.shows_fault() ? "shows fault" : "shows no fault"
             ));
  end
  drain_fifo(popped, 1'b1);
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 0);
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), hdr("PCS_ALARM_ENABLE_RESET"));
  clear_alarms();
endtask

task automatic test_boot_alarm();
  int none[$];
  int late_latency = (RefWords - PhysWordsPerBank) / (2 * NumBanks) + 8;

  init_roles();
  reset_and_init();
  boot_alarm_calibrate();

  boot_alarm_fuse('{4, 11, 2 * NumBanks - 1}, -1, late_latency);
  boot_alarm_fuse(none, 2 * NumBanks - 1, late_latency);
  boot_alarm_fuse(none, 6, 4);
  boot_alarm_retire();

  safety.alarm_summary("boot_alarm");
  foreach (boot_alarm_causes[index]) begin
    string what = boot_alarm_causes[index];
    string at_end = "no cause at the end of boot";
    if (boot_alarm_end_bound[what] > BootAlarmBudget) begin
      at_end = $sformatf(
          "held through the end of boot %0d cycles later, not timed there",
          boot_alarm_end_bound[what]
      );
    end else if (boot_alarm_end_bound[what] >= 0) begin
      at_end = $sformatf("at most %0d at the end of boot", boot_alarm_end_bound[what]);
    end
    $display(
        "boot_alarm: %s: %0d measured, fault_o %0d to %0d cycles (irq_o %0d to %0d, %0d to fault_o), %s, budget %0d, %s",
        what, boot_alarm_count[what], boot_alarm_low[what], boot_alarm_high[what],
        boot_alarm_low[what] - boot_alarm_offset, boot_alarm_high[what] - boot_alarm_offset,
        boot_alarm_offset, at_end, BootAlarmBudget,
        boot_alarm_misses[what] == 0 ? "met" : "missed");
  end
endtask
