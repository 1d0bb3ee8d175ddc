// one transition of the boot-test strap at each offset from -3 to +3 cycles around the cycle in
// which it is sampled, both ways, after a fuse load whose last word is acknowledged and after one
// that times out: the boot test runs exactly when the strap is high in the sampling cycle

localparam int StrapFuseLatency = 5;
localparam int StrapOffsetMax = 3;

typedef struct {
  bit timeout_end;
  bit first_value;
  int offset;
  bit full;
} strap_case_t;

// the flip is planned from the request, because the macro answers a fixed latency after it; the
// sampling cycle returned is the one seen at the port: two cycles after the acknowledge of the last
// word, or the first cycle with fuse_req_o low after an unanswered request
task automatic strap_flip(input strap_case_t strap_case, output longint sample_cycle,
                          output longint flip_cycle);
  int last_word = 2 * NumBanks - 1;
  int answered_word = -1;
  longint request = -1;
  longint answered = -1;
  bit requesting = 1'b0;
  bit flipped = 1'b0;
  longint deadline = cycle + BootPowerCycles + 8 + PhysWordsPerBank + 2 * NumBanks * (StrapFuseLatency + 8) +
      FuseTimeoutCycles + 400;

  sample_cycle = -1;
  flip_cycle   = -1;
  while ((sample_cycle < 0 || !flipped) && cycle < deadline) begin
    @(negedge clk);
    if (cycle == flip_cycle) begin
      boot_test = !strap_case.first_value;
      flipped   = 1'b1;
    end

    if (fuse_req === 1'b1) begin
      if (request < 0 && (strap_case.timeout_end || int'(fuse_addr) == last_word)) begin
        request = cycle;
        flip_cycle = strap_case.offset + (strap_case.timeout_end ?
            request + FuseTimeoutCycles : request + StrapFuseLatency + 2);
      end
      if (fuse_ack === 1'b1) begin
        answered = cycle;
        answered_word = int'(fuse_addr);
      end
      requesting = 1'b1;
    end else if (requesting) begin
      requesting = 1'b0;
      if (answered != cycle - 1) begin
        sample_cycle = cycle;
      end else if (answered_word == last_word) begin
        sample_cycle = cycle + 1;
      end
    end
  end
  if (sample_cycle < 0 || !flipped) begin
    tb_error($sformatf(
             "boot_strap_edge: fuse load end %0d, strap flip %0d, not both seen by %0d",
             sample_cycle,
             flip_cycle,
             cycle
             ));
  end
endtask

// BOOT_STATUS back to back until boot is done, or until the boot test has been seen running
task automatic strap_poll(input bit stop_in_test, input longint deadline);
  int test_reads = 0;
  boot_samples.delete();
  forever begin
    boot_sample_t sample;
    int gap = 0;
    sample.start = cycle;
    read_boot_status(sample.phase, sample.test_run, sample.done_bit);
    sample.done = apb.last_done;
    boot_samples.push_back(sample);
    if (sample.done_bit) begin
      break;
    end
    if (sample.phase == BootPhaseTest) begin
      test_reads++;
      if (test_reads >= 4) begin
        if (stop_in_test) begin
          break;
        end
        gap = 256;
      end
    end
    if (boot_done_cycle >= 0 && cycle > boot_done_cycle + 16 + gap) begin
      tb_error($sformatf(
               "BOOT_STATUS.done still 0 at %0d, boot_done_o rose at %0d", cycle, boot_done_cycle));
      break;
    end
    if (cycle > deadline) begin
      tb_error($sformatf(
               "boot_strap_edge: BOOT_STATUS shows phase %0d at %0d, %0d cycles after reset",
               sample.phase,
               cycle,
               cycle - release_cycle
               ));
      break;
    end
    wait_cycles(gap);
  end
endtask

// phases in order, the fuse phase ending in the sampling cycle, the test phase and test_run
// exactly when the strap was high in it; each kind of error is reported once a boot
function automatic void check_strap_phases(input bit sampled, input longint sample_cycle,
                                           input string what, output string trail);
  int last = -1;
  bit test_seen = 1'b0;
  bit reported[5] = '{default: 1'b0};
  trail = "";
  foreach (boot_samples[index]) begin
    boot_sample_t sample = boot_samples[index];
    string error_text = "";
    int kind = -1;
    if (index == 0 || sample.phase != last) begin
      trail = {trail, $sformatf(" %0d", sample.phase)};
    end
    if (boot_phase_rank(sample.phase) < boot_phase_rank(last) || boot_phase_rank(sample.phase) < 0) begin
      kind = 0;
      error_text = $sformatf("BOOT_STATUS.phase %0d at %0d after phase %0d", sample.phase,
                             sample.done, last);
    end else if (boot_phase_rank(sample.phase) > boot_phase_rank(BootPhaseFuse) &&
                 sample.done <= sample_cycle ||
                 boot_phase_rank(sample.phase) <= boot_phase_rank(BootPhaseFuse) &&
                 sample.done >= sample_cycle + 4) begin
      kind = 1;
      error_text = $sformatf(
          "BOOT_STATUS.phase %0d read at %0d, the sampling cycle is %0d",
          sample.phase,
          sample.done,
          sample_cycle
      );
    end else if (sample.phase == BootPhaseTest && !sampled) begin
      kind = 2;
      error_text = $sformatf("BOOT_STATUS shows the test phase at %0d, the strap was sampled low",
                             sample.done);
    end else if (sample.phase == BootPhaseTest && !sample.test_run) begin
      kind = 3;
      error_text =
          $sformatf("BOOT_STATUS shows the test phase at %0d with test_run 0", sample.done);
    end else if (sample.test_run && !sampled) begin
      kind = 4;
      error_text =
          $sformatf("BOOT_STATUS.test_run set at %0d, the strap was sampled low", sample.done);
    end
    if (kind >= 0 && !reported[kind]) begin
      reported[kind] = 1'b1;
      tb_error($sformatf("%s: %s", what, error_text));
    end
    test_seen |= sample.phase == BootPhaseTest;
    last = sample.phase;
  end
  if (sampled && !test_seen) begin
    tb_error($sformatf(
             "%s: BOOT_STATUS never showed the test phase, the strap was sampled high", what));
  end
  if (boot_samples.size() == 0 || boot_samples[0].phase != BootPhasePower) begin
    tb_error($sformatf("%s: BOOT_STATUS did not start in the power phase", what));
  end
endfunction

task automatic strap_boot(input strap_case_t strap_case, inout int flips_at_sample,
                          inout int tests_run, inout int boots_done);
  longint sample_cycle;
  longint flip_cycle;
  longint seen_offset;
  longint bound;
  bit sampled;
  bit reached_done;
  string load_end;
  string direction;
  string value;
  string ending;
  string what;
  string trail;
  int popped;

  // if and else, because Verilator pads a choice between two string literals to the longer one
  load_end = "last fuse word acknowledged";
  if (strap_case.timeout_end) begin
    load_end = "fuse load timed out";
  end
  direction = "low to high";
  if (strap_case.first_value) begin
    direction = "high to low";
  end
  what = $sformatf("boot_strap_edge: %s, strap %s at offset %0d", load_end, direction,
                   strap_case.offset);
  @(negedge clk);
  fuse_defaults();
  fuse.latency_min = StrapFuseLatency;
  fuse.latency_max = StrapFuseLatency;
  if (strap_case.timeout_end) begin
    fuse.mute = 1'b1;
  end else begin
    fuse_map(3, 0, 11);
    fuse_mark_bad(6, 1);
    fuse.stray_acks = strap_case.first_value;
  end
  boot_test   = strap_case.first_value;
  model_strap = int'(strap_case.first_value);
  apply_reset(4);

  // the model takes the value in the sampling cycle, from the cycles seen at the port
  fork
    begin
      strap_flip(strap_case, sample_cycle, flip_cycle);
      sampled = flip_cycle <= sample_cycle ? !strap_case.first_value : strap_case.first_value;
      model_strap = int'(sampled);
      pcs_boot_strap(model_strap);
    end
    strap_poll(!strap_case.full, release_cycle + (strap_case.full ? 1_000_000 : 4 * RefWords));
  join

  seen_offset = flip_cycle - sample_cycle;
  if (seen_offset != strap_case.offset) begin
    tb_error($sformatf(
             "%s: the flip at %0d is %0d cycles from the sampling cycle %0d",
             what,
             flip_cycle,
             seen_offset,
             sample_cycle
             ));
  end
  check_strap_phases(sampled, sample_cycle, what, trail);
  reached_done = boot_samples.size() > 0 && boot_samples[$].done_bit;
  value = "low";
  if (sampled) begin
    value = "high";
  end
  ending = "reset in the boot test";
  if (reached_done) begin
    ending = "boot done";
  end
  $display("%s: flip at %0d, sampling cycle %0d (%0d after reset), sampled %s, phases%s, %s", what,
           flip_cycle, sample_cycle, sample_cycle - release_cycle, value, trail, ending);
  flips_at_sample += seen_offset == 0;
  tests_run += sampled;

  // the whole outcome for every boot that reaches boot_done_o
  if (reached_done) begin
    boots_done++;
    if (sampled) begin
      bound = pcs_boot_cycles_estimate(RefWords) + pcs_boot_cycles_tolerance();
    end else begin
      bound = fuse.load_end - release_cycle > RefWords ? fuse.load_end - release_cycle : RefWords;
      bound += 32;
    end
    wait_init(bound);
    pcs_boot_expect_reports();
    wait_cycles(300);
    check_boot_outcome(what, sampled);
    drain_fifo(popped);
  end else if (!strap_case.full && !sampled) begin
    tb_error($sformatf("%s: boot stopped without boot_done_o", what));
  end
endtask

task automatic test_boot_strap_edge();
  strap_case_t cases[$];
  int flips_at_sample = 0;
  int tests_run = 0;
  int boots_done = 0;

  init_roles();
  for (int timeout_end = 0; timeout_end < 2; timeout_end++) begin
    for (int first_value = 0; first_value < 2; first_value++) begin
      for (int offset = -StrapOffsetMax; offset <= StrapOffsetMax; offset++) begin
        strap_case_t strap_case;
        strap_case.timeout_end = timeout_end;
        strap_case.first_value = first_value;
        strap_case.offset = offset;
        // one boot with the boot test runs to its end, flipped high in the sampling cycle
        strap_case.full = !timeout_end && !first_value && offset == 0;
        cases.push_back(strap_case);
      end
    end
  end

  foreach (cases[index]) begin
    strap_boot(cases[index], flips_at_sample, tests_run, boots_done);
  end
  model_strap = -1;
  $display(
      "boot_strap_edge: %0d boots, %0d changed in the sampling cycle, %0d boot tests run, %0d boots to boot_done_o",
      cases.size(), flips_at_sample, tests_run, boots_done);
  if (flips_at_sample != 4 || tests_run != 2 * (2 * StrapOffsetMax + 1) || boots_done == 0) begin
    tb_error($sformatf(
             "boot_strap_edge: %0d changes in the sampling cycle, %0d boot tests run",
             flips_at_sample,
             tests_run
             ));
  end
endtask
