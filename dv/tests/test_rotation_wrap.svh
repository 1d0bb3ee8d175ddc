// rotation period at the top level with event traffic on every channel and the four wrappers
// under test for the whole run, every bank's completed tests timed from the registers
localparam int PeriodTarget = 40;

// completed tests per bank: the cycle of each pass, estimated by the first ROT_STATUS read that
// counted it, and the longest interval between two passes
int period_seq[NumBanks];
int period_passes[NumBanks];
longint period_last_pass[NumBanks];
longint period_longest[NumBanks];
longint period_done_at[int];
int period_seq_bank[int];
int period_done_seen;
int period_poll_gap;
longint period_polls;
bit period_watch_on;
bit period_watch_done;

// wrapper progress from WRAP_DONE: completions seen, the cycle of the last one and the longest
// wait between two of them
int progress_tests[WrapBuffers];
int progress_sweeps[WrapBuffers];
int progress_tests_from[WrapBuffers];
int progress_sweeps_from[WrapBuffers];
int progress_tests_swap[WrapBuffers];
int progress_sweeps_swap[WrapBuffers];
longint progress_moved[WrapBuffers];
longint progress_wait_max[WrapBuffers];
bit progress_stalled[WrapBuffers];
longint progress_stall_limit;
bit progress_on;
bit progress_done;

function automatic int period_fewest();
  int fewest = period_passes[0];
  for (int bank = 1; bank < NumBanks; bank++) begin
    if (period_passes[bank] < fewest) begin
      fewest = period_passes[bank];
    end
  end
  return fewest;
endfunction

function automatic void period_pass(int bank, int seq);
  longint at;
  // a test that passed between the ROT_STATUS read and this sweep counts from now
  at = period_done_at.exists(seq) ? period_done_at[seq] : cycle;
  if (period_seq_bank.exists(seq)) begin
    tb_error($sformatf("banks %0d and %0d both show test_seq %0d", period_seq_bank[seq], bank, seq
             ));
  end
  period_seq_bank[seq] = bank;
  if (period_passes[bank] > 0 && at - period_last_pass[bank] > period_longest[bank]) begin
    period_longest[bank] = at - period_last_pass[bank];
  end
  period_seq[bank] = seq;
  period_last_pass[bank] = at;
  period_passes[bank]++;
endfunction

// tests_done, and every bank's test_seq once it has moved
task automatic period_poll();
  int unsigned data;
  int done;
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  done = get_field(data, "PCS_ROT_STATUS_TESTS_DONE");
  period_polls++;
  if (done < period_done_seen) begin
    tb_error($sformatf("ROT_STATUS.tests_done went back from %0d to %0d", period_done_seen, done));
  end
  if (done <= period_done_seen) begin
    return;
  end
  for (int value = period_done_seen + 1; value <= done; value++) begin
    period_done_at[value] = cycle;
  end
  period_done_seen = done;
  for (int bank = 0; bank < NumBanks; bank++) begin
    int seq;
    rd(bank_state_reg(bank), data);
    seq = get_field(data, "PCS_BANK_STATE_TEST_SEQ");
    if (seq != period_seq[bank]) begin
      period_pass(bank, seq);
    end
  end
endtask

task automatic period_watch_start();
  for (int bank = 0; bank < NumBanks; bank++) begin
    period_seq[bank] = 0;
    period_passes[bank] = 0;
    period_last_pass[bank] = -1;
    period_longest[bank] = 0;
  end
  period_done_at.delete();
  period_seq_bank.delete();
  period_done_seen = 0;
  period_polls = 0;
  period_watch_on = 1'b1;
  period_watch_done = 1'b0;
  fork
    begin
      while (period_watch_on) begin
        period_poll();
        wait_cycles(period_poll_gap);
      end
      period_watch_done = 1'b1;
    end
  join_none
endtask

task automatic period_watch_stop();
  period_watch_on = 1'b0;
  while (!period_watch_done) begin
    wait_cycles(10);
  end
endtask

task automatic progress_read(input int wrapper, output int tests, output int sweeps);
  int unsigned data;
  rd(wrap_reg("DONE", wrapper), data);
  tests  = get_field(data, "PCS_WRAP_DONE_TESTS");
  sweeps = get_field(data, "PCS_WRAP_DONE_SWEEPS");
endtask

// WRAP_DONE of every wrapper every few thousand cycles; a wrapper whose count stands still for
// longer than the limit has stopped
task automatic progress_start();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    progress_read(wrapper, progress_tests_from[wrapper], progress_sweeps_from[wrapper]);
    progress_tests[wrapper] = progress_tests_from[wrapper];
    progress_sweeps[wrapper] = progress_sweeps_from[wrapper];
    progress_moved[wrapper] = cycle;
    progress_wait_max[wrapper] = 0;
    progress_stalled[wrapper] = 1'b0;
  end
  progress_on   = 1'b1;
  progress_done = 1'b0;
  fork
    begin
      while (progress_on) begin
        wait_cycles(5000);
        for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
          int tests;
          int sweeps;
          progress_read(wrapper, tests, sweeps);
          if (tests != progress_tests[wrapper]) begin
            if (cycle - progress_moved[wrapper] > progress_wait_max[wrapper]) begin
              progress_wait_max[wrapper] = cycle - progress_moved[wrapper];
            end
            progress_moved[wrapper] = cycle;
          end else if (!progress_stalled[wrapper] &&
                       cycle - progress_moved[wrapper] > progress_stall_limit) begin
            progress_stalled[wrapper] = 1'b1;
            tb_error($sformatf(
                     "wrapper %0d: WRAP_DONE stands at %0d tests since cycle %0d",
                     wrapper,
                     tests,
                     progress_moved[wrapper]
                     ));
          end
          progress_tests[wrapper]  = tests;
          progress_sweeps[wrapper] = sweeps;
        end
      end
      progress_done = 1'b1;
    end
  join_none
endtask

task automatic progress_stop();
  progress_on = 1'b0;
  while (!progress_done) begin
    wait_cycles(10);
  end
endtask

function automatic string period_mode_name(int mode);
  return mode == WrapModeMarch ? "march" : mode == WrapModeTransparent ? "transparent" : "off";
endfunction

// a string, since a choice between two literals is padded to the longer one by Verilator
function automatic string period_with(bit wrappers_on);
  if (wrappers_on) begin
    return "with";
  end
  return "without";
endfunction

task automatic test_rotation_wrap();
  longint slot_cycles;
  longint cycle_limit;
  longint first_slot;
  longint measure_start;
  longint swapped_at;
  longint interval_max;
  longint open_max;
  int interval_bank;
  int open_bank;
  int tests_wanted;
  int swap_modes;
  bit wrappers_on;
  int mode[WrapBuffers];
  int mode_first[WrapBuffers];
  int unsigned data;
  int done_count[WrapBuffers];
  bit applied;
  bit over_target;
  string verdict;
  real slots;
  longint offered;
  longint accepted;
  longint lost_cycles;
  longint overruns;
  int popped;

  if (!$value$plusargs("slot_cycles=%d", slot_cycles)) begin
    slot_cycles = 85_000;
  end
  if (!$value$plusargs("tests=%d", tests_wanted)) begin
    tests_wanted = 2;
  end
  if (!$value$plusargs("cycle_limit=%d", cycle_limit)) begin
    cycle_limit = 2 * PeriodTarget * slot_cycles + 1_000_000;
  end
  if (!$value$plusargs("poll_gap=%d", period_poll_gap)) begin
    period_poll_gap = 64;
  end
  if (!$value$plusargs("wrap_stall=%d", progress_stall_limit)) begin
    progress_stall_limit = 1_000_000;
  end
  if (!$value$plusargs("swap_modes=%d", swap_modes)) begin
    swap_modes = 1;
  end
  // the control run leaves every wrapper off
  wrappers_on = !$test$plusargs("wrappers_off");
  if (!wrappers_on) begin
    swap_modes = 0;
  end
  if (!$test$plusargs("watchdog=")) begin
    watchdog_limit = cycle_limit + 3_000_000;
  end
  if (NumChannels != 16) begin
    tb_error($sformatf(
             "rotation_wrap measures the 34 banks of 16 channels, not %0d channels", NumChannels));
  end
  $display(
      "rotation_wrap: %0d-cycle slots, every bank to %0d tests within %0d cycles, ROT_STATUS read every %0d cycles, a wrapper stalled after %0d cycles",
      slot_cycles, tests_wanted, cycle_limit, period_poll_gap, progress_stall_limit);

  // the peak detector uses every buffer and grants after 1 to 60 cycles
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_traffic(wrapper, 20, 20);
    wrap_grant_delay(wrapper, 1, 60);
  end
  init_roles();
  reset_and_init();

  // reset values in force: rotation alone, the default march program, spares not gated
  rd(hdr("PCS_ACTIVE_TEST_CTRL_OFFSET"), data);
  if (data != hdr("PCS_TEST_CTRL_RESET")) begin
    tb_error($sformatf("ACTIVE_TEST_CTRL 0x%08x, not the reset value", data));
  end
  rd(hdr("PCS_ACTIVE_MARCH_CTRL_OFFSET"), data);
  if (data != hdr("PCS_MARCH_CTRL_RESET")) begin
    tb_error($sformatf("ACTIVE_MARCH_CTRL 0x%08x, not the default program", data));
  end
  rd(hdr("PCS_ACTIVE_PWR_CTRL_OFFSET"), data);
  if (data[hdr("PCS_PWR_CTRL_GATE_SPARES_SHIFT")]) begin
    tb_error($sformatf("ACTIVE_PWR_CTRL 0x%08x gates the spares", data));
  end
  period_watch_start();

  // every word of the transparent buffers written, also in the control run so that its slots start
  // in the same cycle, then the modes with the programs' pauses kept, in force from channel 0's
  // first boundary
  wrap_fill_all(4'b0101);
  mode = '{WrapModeOff, WrapModeOff, WrapModeOff, WrapModeOff};
  if (wrappers_on) begin
    mode = '{WrapModeTransparent, WrapModeMarch, WrapModeTransparent, WrapModeMarch};
    for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
      wrap_mode(wrapper, mode[wrapper], 1'b0);
    end
    wr(hdr("PCS_COMMIT_OFFSET"), 1);
  end

  // photon traffic in about 8% of cycles per channel: bursts of 1 to 3 events on one time
  // starting in 4% of cycles, a quarter of them within three bins of a drifting target and the
  // rest an ambient background over the 4,096 bins
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 3;
    tdc.set_target(channel, 0, $urandom_range(30000, 2000), 24, int'($urandom_range(16)) - 8);
    tdc.target_share[channel] = 250;
    tdc.set_mode(channel, ModeTarget, 40);
  end
  axis.ready_percent = 90;

  // slot starts staggered by a sixteenth of a slot, channel 0 first
  first_slot = cycle + 20;
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.start_slots(channel, first_slot + channel * (slot_cycles / NumChannels), int'(slot_cycles),
                    0);
  end
  if (wrappers_on) begin
    wait_global_applied(slot_cycles + 1000, applied);
  end
  measure_start = cycle;
  if (wrappers_on) begin
    progress_start();
  end
  start_sampler(20_000);

  // until every bank has its tests; the modes swap once every bank has passed one test
  swapped_at = -1;
  mode_first = mode;
  while (period_fewest() < tests_wanted && cycle < cycle_limit) begin
    wait_cycles(2000);
    if (swap_modes != 0 && swapped_at < 0 && period_fewest() >= 1) begin
      for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
        mode[wrapper] = mode[wrapper] == WrapModeMarch ? WrapModeTransparent : WrapModeMarch;
        wrap_mode(wrapper, mode[wrapper], 1'b0);
      end
      wr(hdr("PCS_COMMIT_OFFSET"), 1);
      swapped_at = cycle;
      progress_tests_swap = progress_tests;
      progress_sweeps_swap = progress_sweeps;
      $display("rotation_wrap: %0d: every bank tested once, modes swapped to %s, %s, %s, %s",
               cycle, period_mode_name(mode[0]), period_mode_name(mode[1]), period_mode_name(
               mode[2]), period_mode_name(mode[3]));
    end
  end
  period_watch_stop();
  if (wrappers_on) begin
    progress_stop();
  end
  stop_sampler();

  // intervals, and the open interval of each bank at the end
  interval_max = 0;
  interval_bank = -1;
  open_max = 0;
  open_bank = -1;
  for (int bank = 0; bank < NumBanks; bank++) begin
    longint open_interval = period_last_pass[bank] >= 0 ? cycle - period_last_pass[bank] : 0;
    $display(
        "rotation_wrap: bank %2d: %0d tests, longest interval %0d cycles (%0.2f slots), open %0d cycles at the end",
        bank, period_passes[bank], period_longest[bank],
        real'(period_longest[bank]) / real'(slot_cycles), open_interval);
    if (period_longest[bank] > interval_max) begin
      interval_max  = period_longest[bank];
      interval_bank = bank;
    end
    if (open_interval > open_max) begin
      open_max  = open_interval;
      open_bank = bank;
    end
  end
  slots = real'(interval_max) / real'(slot_cycles);
  $display(
      "rotation_wrap: slot %0d cycles, %0d cycles run, %0d tests, %0d exchanges seen, fewest tests of a bank %0d, %0d ROT_STATUS reads",
      slot_cycles, cycle, period_done_seen, exchanges_seen, period_fewest(), period_polls);
  $display(
      "rotation_wrap: longest interval between two tests of one bank %0d cycles, %0.2f slots (bank %0d)",
      interval_max, slots, interval_bank);
  $display("rotation_wrap: longest open interval at the end %0d cycles, %0.2f slots (bank %0d)",
           open_max, real'(open_max) / real'(slot_cycles), open_bank);

  // wrapper progress over the measurement, split at the swap by the monitor's last reads before
  // it; the grant in progress at the swap, and the next one if it starts before channel 0's
  // boundary, still run the first mode
  for (int wrapper = 0; wrapper < WrapBuffers && wrappers_on; wrapper++) begin
    int unsigned fails;
    int unsigned errors_seen;
    rd(wrap_reg("FAILS", wrapper), fails);
    rd(wrap_reg("ERRORS", wrapper), errors_seen);
    if (swapped_at < 0) begin
      progress_tests_swap[wrapper]  = progress_tests[wrapper];
      progress_sweeps_swap[wrapper] = progress_sweeps[wrapper];
    end
    $display(
        "rotation_wrap: progress of wrapper %0d (%0d x %0d) over %0d cycles: %0d tests or segments and %0d sweeps or passed tests before the swap (%s), %0d and %0d after it (%s), longest wait between two %0d cycles, WRAP_FAILS 0x%08x, WRAP_ERRORS 0x%08x",
        wrapper, WrapWordsOf[wrapper], WrapWidthOf[wrapper], cycle - measure_start,
        progress_tests_swap[wrapper] - progress_tests_from[wrapper],
        progress_sweeps_swap[wrapper] - progress_sweeps_from[wrapper], period_mode_name(
        mode_first[wrapper]), progress_tests[wrapper] - progress_tests_swap[wrapper],
        progress_sweeps[wrapper] - progress_sweeps_swap[wrapper], period_mode_name(mode[wrapper]),
        progress_wait_max[wrapper], fails, errors_seen);
    if (swapped_at >= 0 && progress_tests[wrapper] == progress_tests_swap[wrapper]) begin
      tb_error($sformatf("wrapper %0d completed no test after the modes were swapped", wrapper));
    end
    if (progress_tests[wrapper] == progress_tests_from[wrapper]) begin
      tb_error($sformatf("wrapper %0d completed no test during the measurement", wrapper));
    end
    if (fails != 0) begin
      tb_error($sformatf("wrapper %0d: WRAP_FAILS 0x%08x without a fault", wrapper, fails));
    end
  end
  if (swap_modes != 0 && swapped_at < 0) begin
    tb_error("the wrapper modes were never swapped");
  end

  // the period against the target
  if (period_fewest() < tests_wanted) begin
    tb_error($sformatf("a bank completed %0d tests within %0d cycles", period_fewest(), cycle_limit
             ));
  end
  over_target = interval_max > longint'(PeriodTarget) * slot_cycles ||
      open_max > longint'(PeriodTarget) * slot_cycles;
  // every bank needs its tests for a period to be measured at all
  verdict = period_fewest() < tests_wanted || over_target ? "FAIL" : "PASS";
  $display("rotation period %0.2f slots at %0d-cycle slots %s wrapper tests: %s against %0d slots",
           slots, slot_cycles, period_with(wrappers_on), verdict, PeriodTarget);
  if (over_target) begin
    tb_error("rotation period over the target");
  end

  // wrappers off at channel 0's next boundary, then the tests in progress end
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_mode(wrapper, WrapModeOff);
  end
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_global_applied(slot_cycles + 1000, applied);
  wrap_wait_idle(1_000_000);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    rd(wrap_reg("DONE", wrapper), data);
    done_count[wrapper] = get_field(data, "PCS_WRAP_DONE_TESTS");
    if (done_count[wrapper] != pcs_wrap_value(
            wrapper, WrapTests
        ) + pcs_wrap_value(
            wrapper, WrapSegments
        )) begin
      tb_error($sformatf(
               "wrapper %0d: %0d tests or segments done, model %0d",
               wrapper,
               done_count[wrapper],
               pcs_wrap_value(
                   wrapper, WrapTests
               ) + pcs_wrap_value(
                   wrapper, WrapSegments
               )
               ));
    end
  end

  // the buffers in transparent mode at the end read back against the user's copies
  if (wrappers_on) begin
    wrap_read_all(swapped_at >= 0 ? 4'b1010 : 4'b0101);
  end

  // events against the scoreboard
  flush();
  check_counters();
  for (int channel = 0; channel < NumChannels; channel++) begin
    int unsigned value;
    offered += pcs_model_stat(channel, StatOffered);
    accepted += pcs_model_expect(channel, ModelAccepted);
    overruns += pcs_model_expect(channel, ModelOverruns);
    rd(ch_reg("ACCEPTED", channel), value);
    lost_cycles += pcs_model_expect(channel, ModelAccepted) - value;
  end
  $display(
      "rotation_wrap: events offered %0d, accepted %0d, lost or miscounted %0d, overruns %0d, %0d packets, %0d beats (%0d against the model wrong), %0d stalled",
      offered, accepted, lost_cycles + axis.beat_errors, overruns, axis.packets, axis.beats,
      axis.beat_errors, axis.stall_cycles);
  if (lost_cycles != 0 || axis.beat_errors != 0) begin
    tb_error("events lost or miscounted");
  end
  check_class_counts(32'h7ff);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x after a run without faults", data));
  end
  wrap_end("rotation_wrap");
endtask
