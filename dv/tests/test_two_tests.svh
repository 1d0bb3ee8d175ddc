// memory accesses of every bank, sampled from the memory model's probes
localparam int ActivityPeriod = 128;
localparam int TwoTestsSlot = 7000;
// an armed bank is exchanged once its channel's next boundary has passed and its packet is out,
// behind up to one packet of every channel
localparam int TwoTestsExchangeMax = TwoTestsSlot + 400 + 4 * 1300;

typedef longint bank_counts_t[NumBanks];

typedef struct {
  longint from;
  longint to;
  int element;
} pause_t;

longint activity_at[$];
bank_counts_t activity_count[$];
bit activity_on;

task automatic start_activity();
  activity_on = 1'b1;
  fork
    begin
      while (activity_on) begin
        bank_counts_t counts;
        for (int bank = 0; bank < NumBanks; bank++) begin
          counts[bank] = reads[bank] + writes[bank];
        end
        activity_at.push_back(cycle);
        activity_count.push_back(counts);
        wait_cycles(ActivityPeriod);
      end
    end
  join_none
endtask

// every sample window inside (from, to): no access to the pausing bank, some to the marching one
task automatic check_overlap(input int pausing, input int marching, input longint from,
                             input longint to);
  int windows = 0;
  int pausing_windows = 0;
  int marching_windows = 0;
  for (int index = 0; index + 1 < activity_at.size(); index++) begin
    if (activity_at[index] <= from || activity_at[index+1] >= to) begin
      continue;
    end
    windows++;
    pausing_windows += activity_count[index+1][pausing] != activity_count[index][pausing];
    marching_windows += activity_count[index+1][marching] != activity_count[index][marching];
  end
  $display(
      "two_tests: %0d windows of %0d cycles between %0d and %0d: bank %0d accessed in %0d, bank %0d in %0d",
      windows, ActivityPeriod, from, to, pausing, pausing_windows, marching, marching_windows);
  if (windows < (to - from) / ActivityPeriod - 3) begin
    tb_error($sformatf("only %0d access samples between %0d and %0d", windows, from, to));
  end
  if (pausing_windows != 0) begin
    tb_error($sformatf("bank %0d accessed in %0d windows of its pause", pausing, pausing_windows));
  end
  if (marching_windows != windows) begin
    tb_error($sformatf(
             "bank %0d idle in %0d of %0d windows while bank %0d paused",
             marching,
             windows - marching_windows,
             windows,
             pausing
             ));
  end
endtask

// the program in force after reset, read back; the model checks every read against the header
task automatic read_march_program(output int unsigned elements[$], output int unsigned control);
  int unsigned data;
  rd(hdr("PCS_MARCH_CTRL_OFFSET"), control);
  elements.delete();
  for (int index = 0; index <= get_field(control, "PCS_MARCH_CTRL_LAST"); index++) begin
    rd(march_elem_reg(index), data);
    elements.push_back(data);
  end
endtask

function automatic bit element_bit(int unsigned element, string name);
  return element[hdr(name)];
endfunction

// cycles from the start of a test to each pause and to the end of its march, at one
// operation per cycle; a passing test adds the clear of 1,024 words
function automatic void program_timing(input int unsigned elements[$], input int unsigned control,
                                       output pause_t pauses[$], output longint march_end);
  int unsigned backgrounds = get_field(control, "PCS_MARCH_CTRL_BG_MASK");
  int first = -1;
  longint at = 0;
  pauses.delete();
  for (int background = 0; background < 7; background++) begin
    if (!backgrounds[background]) begin
      continue;
    end
    if (first < 0) begin
      first = background;
    end
    foreach (elements[index]) begin
      if (element_bit(elements[index], "PCS_ELEM_FIRST_BG_SHIFT") && background != first) begin
        continue;
      end
      if (element_bit(elements[index], "PCS_ELEM_PAUSE_SHIFT")) begin
        pause_t pause;
        pause.from = at;
        at += elements[index] >> hdr("PCS_ELEM_PAUSE_LENGTH_SHIFT");
        pause.to = at;
        pause.element = index;
        if (pause.to > pause.from) begin
          pauses.push_back(pause);
        end
      end else begin
        at += 1024 * get_field(elements[index], "PCS_ELEM_OP_COUNT");
      end
    end
  end
  march_end = at;
endfunction

// last access before a pause element and first after it, both single-word accesses
function automatic void pause_edges(input int unsigned elements[$], input int index,
                                    output int last_word, output bit last_write,
                                    output int next_word, output bit next_write);
  int unsigned preceding = elements[index-1];
  int unsigned following = elements[index+1];
  int operations = get_field(preceding, "PCS_ELEM_OP_COUNT");
  last_word  = element_bit(preceding, "PCS_ELEM_DOWN_SHIFT") ? 0 : 1023;
  last_write = preceding[hdr("PCS_ELEM_OP_WRITE_SHIFT0")+hdr("PCS_ELEM_OP_STRIDE")*(operations-1)];
  next_word  = element_bit(following, "PCS_ELEM_DOWN_SHIFT") ? 1023 : 0;
  next_write = element_bit(following, "PCS_ELEM_OP_WRITE_SHIFT0");
endfunction

function automatic int bank_role_of(int unsigned state);
  return get_field(state, "PCS_BANK_STATE_ROLE");
endfunction

task automatic wait_under_test(input int bank, input longint limit, output int engine,
                               output longint seen);
  int unsigned data;
  longint deadline = cycle + limit;
  engine = -1;
  seen   = -1;
  do begin
    rd(bank_state_reg(bank), data);
    if (under_test(data)) begin
      engine = test_engine(data);
      seen   = apb.last_done;
    end else begin
      wait_cycles(40);
    end
  end while (seen < 0 && cycle < deadline);
endtask

// the first bank outside skip found in testing, or under test when started is set
task automatic find_test(input int skip[$], input longint limit, input bit started, output int bank,
                         output longint seen);
  int unsigned data;
  longint deadline = cycle + limit;
  bank = -1;
  seen = -1;
  while (bank < 0 && cycle < deadline) begin
    for (int index = 0; index < NumBanks && bank < 0; index++) begin
      bit skipped = 1'b0;
      foreach (skip[position]) begin
        skipped |= skip[position] == index;
      end
      if (skipped) begin
        continue;
      end
      rd(bank_state_reg(index), data);
      if (bank_role_of(data) == hdr("PCS_ROLE_TESTING") && (!started || under_test(data))) begin
        bank = index;
        seen = apb.last_done;
      end
    end
    if (bank < 0) begin
      wait_cycles(48);
    end
  end
endtask

task automatic expect_bank(input int bank, input int wanted_role, input int wanted_engine,
                           input string when, output int unsigned data);
  rd(bank_state_reg(bank), data);
  $display("two_tests: %s: BANK_STATE[%0d] 0x%08x role %0d under test %0d engine %0d test_seq %0d",
           when, bank, data, bank_role_of(data), under_test(data), test_engine(data), get_field(
           data, "PCS_BANK_STATE_TEST_SEQ"));
  if (bank_role_of(data) != wanted_role) begin
    tb_error($sformatf(
             "%s: bank %0d in role %0d, expected %0d", when, bank, bank_role_of(data), wanted_role
             ));
  end else if (wanted_engine >= 0 && (!under_test(
          data
      ) || test_engine(
          data
      ) != wanted_engine)) begin
    tb_error($sformatf(
             "%s: bank %0d shows under test %0d on engine %0d, expected under test on engine %0d",
             when,
             bank,
             under_test(
                 data
             ),
             test_engine(
                 data
             ),
             wanted_engine
             ));
  end
endtask

task automatic full_rate_traffic();
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1040;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    tdc.peak_word[channel] = channel % 2 ? -1 : $urandom_range(200, 20);
    tdc.peak_spread[channel] = 6;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, TwoTestsSlot, 1'b0, 400);
endtask

task automatic print_rotation_stats(input string name);
  $display(
      "%s: %0d judged role snapshots (%0d skipped), %0d with two banks under test, starts on engine 0: %0d, on engine 1: %0d, longest wait with an engine free %0d cycles",
      name, pcs_model_rotation_stat(RotSnapshots), pcs_model_rotation_stat(RotSkipped),
      pcs_model_rotation_stat(RotTwoUnderTest), pcs_model_rotation_stat(RotStartsEngine0),
      pcs_model_rotation_stat(RotStartsEngine1), pcs_model_rotation_stat(RotLongestWait));
endtask

task automatic finish_two_tests(input string name);
  int popped;
  stop_sampler();
  activity_on = 1'b0;
  flush();
  check_counters();
  check_class_counts(32'h3ff);
  drain_fifo(popped);
  print_rotation_stats(name);
  $display("%s: %0d fifo reports matched the model", name, popped);
endtask

// channel 0 slots without jitter, with a boundary at anchor, so that a global commit lands there;
// no slot is made shorter than the others
task automatic anchor_channel0(input longint anchor);
  longint first = anchor;
  longint earliest = cycle + 20;
  if (earliest < tdc.last_slot[0] + TwoTestsSlot) begin
    earliest = tdc.last_slot[0] + TwoTestsSlot;
  end
  while (first - TwoTestsSlot >= earliest) begin
    first -= TwoTestsSlot;
  end
  if (first < earliest) begin
    tb_error($sformatf("channel 0 boundary at %0d requested at %0d", anchor, cycle));
  end
  tdc.start_slots(0, first, TwoTestsSlot, 0);
endtask

function automatic longint channel0_boundary(longint after);
  longint boundary = tdc.next_slot[0];
  while (boundary < after) begin
    boundary += TwoTestsSlot;
  end
  return boundary;
endfunction

// TEST_CTRL.rotation committed half a slot ahead of the channel 0 boundary at landing
task automatic commit_rotation(input bit enable, input longint landing);
  int unsigned data;
  wait_until(landing - TwoTestsSlot / 2);
  if (tdc.next_slot[0] != landing) begin
    tb_error($sformatf("channel 0's next boundary is at %0d, not at %0d", tdc.next_slot[0], landing
             ));
  end
  wr(hdr("PCS_TEST_CTRL_OFFSET"), int'(enable) << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_until(landing + 8);
  rd(hdr("PCS_ACTIVE_TEST_CTRL_OFFSET"), data);
  $display("two_tests: rotation %s in force from %0d, ACTIVE_TEST_CTRL 0x%0x",
           enable ? "on" : "off", landing, data);
endtask

task automatic test_two_tests();
  int first_spare = 2 * NumChannels;
  int second_spare = first_spare + 1;
  int fault_words[$] = '{517};
  int fault_bits[$] = '{23};
  int expected_cam[$];
  int unsigned elements[$];
  int unsigned control;
  int unsigned data;
  int unsigned x_state;
  pause_t pauses[$];
  longint march_end;
  longint total;
  longint pause_length;
  longint seen;
  longint ended;
  longint deadline;
  longint low;
  longint high;
  longint target;
  longint enable_at;
  longint off_at;
  longint start[2];
  longint retest_start;
  int start_watch[2];
  int retest_watch;
  longint x_seen;
  longint y_seen;
  longint x_pause[3];
  longint y_pause[3];
  int last_word;
  int next_word;
  bit last_write;
  bit next_write;
  int engine[2];
  int skip[$];
  int x_bank;
  int y_bank;
  int x_engine;
  int y_engine;
  int x_watch[3];
  int y_watch[3];
  int done;
  bit repaired;

  init_roles();
  if (pcs_model_rotation_selftest() != 0) begin
    tb_error("the model's rotation checks fail their hand-worked cases");
  end
  @(negedge clk);
  // a stuck cell fails the second spare's first test, which ends without the clear, so its retest
  // starts on engine 1 about 1,024 cycles before the first spare passes; rotation goes off in
  // between, so that the first spare waits ready while the retest runs and the two engines get
  // out of step
  add_stuck_words(second_spare, fault_words, fault_bits);
  apply_reset(4);
  // the boot clear writes word 0 of every bank in its first cycles, so watch from its end
  start_watch[0] = watch_word(first_spare, 0, release_cycle + 1088, 1'b1);
  start_watch[1] = watch_word(second_spare, 0, release_cycle + 1088, 1'b1);
  wait_init();
  pcs_model_cam_open(1);
  read_march_program(elements, control);
  foreach (elements[index]) begin
    pcs_march_element(index, int'(elements[index]));
  end
  pcs_march_control(get_field(control, "PCS_MARCH_CTRL_LAST"), get_field(
                    control, "PCS_MARCH_CTRL_BG_MASK"));
  if (pcs_march_run() != 0 || pcs_march_first_fail() != fault_words[0]) begin
    tb_error($sformatf("model does not predict a failure at word %0d", fault_words[0]));
  end
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), second_spare, pcs_march_first_fail(), -1);
  pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), second_spare, fault_words[0], -1);
  expected_cam.push_back(second_spare * 1024 + fault_words[0]);
  program_timing(elements, control, pauses, march_end);
  total = march_end + 1024;
  $display("two_tests: reset program of %0d elements, 0x%04x: march %0d cycles, %0d with the clear",
           elements.size(), control, march_end, total);
  foreach (pauses[index]) begin
    $display("two_tests:   pause element %0d from %0d to %0d", pauses[index].element,
             pauses[index].from, pauses[index].to);
  end
  if (pauses.size() < 2 || pauses[0].element < 1 || pauses[0].element + 1 >= elements.size()) begin
    tb_error($sformatf(
             "the reset program has %0d pauses, the specification gives two", pauses.size()));
    return;
  end
  pause_edges(elements, pauses[0].element, last_word, last_write, next_word, next_write);
  for (int spare = 0; spare < 2; spare++) begin
    start[spare] = watch_result(start_watch[spare]);
  end
  if (start[0] < 0 || start[1] < 0) begin
    tb_error("the spares' first tests were not seen writing word 0 after reset");
    return;
  end
  retest_watch = watch_word(second_spare, 0, start[1] + march_end - 64, 1'b1);
  off_at = (start[1] + march_end + start[0] + total) / 2;
  $display("two_tests: spares first write word 0 at %0d and %0d; rotation off from %0d", start[0],
           start[1], off_at);

  // every channel at full rate with bursts, rotation on until the second spare's retest has started
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  full_rate_traffic();
  anchor_channel0(off_at);
  start_activity();
  start_sampler(250);

  // both spares under test at once, the first in the queue on engine 0
  wait_under_test(first_spare, 20_000, engine[0], seen);
  wait_under_test(second_spare, 2_000, engine[1], seen);
  $display("two_tests: spares %0d and %0d under test on engines %0d and %0d at %0d", first_spare,
           second_spare, engine[0], engine[1], cycle);
  if (engine[0] != 0 || engine[1] != 1) begin
    tb_error($sformatf(
             "spares %0d and %0d under test on engines %0d and %0d, expected 0 and 1 (-1: not under test)",
             first_spare,
             second_spare,
             engine[0],
             engine[1]
             ));
  end

  commit_rotation(1'b0, off_at);

  // the first spare passes and waits ready, the second fails, is repaired and retested on engine 1
  deadline = cycle + total + 40_000;
  do begin
    wait_cycles(200);
    rd(bank_state_reg(first_spare), data);
  end while (bank_role_of(
      data
  ) != hdr(
      "PCS_ROLE_READY"
  ) && cycle < deadline);
  ended = cycle;
  wait_count(hdr("PCS_CLASS_REPAIR"), 1, 4000, repaired);
  $display("two_tests: first tests over by %0d, %0d cycles after initialization", ended,
           ended - init_cycle);
  if (bank_role_of(data) != hdr("PCS_ROLE_READY") || !repaired) begin
    tb_error($sformatf(
             "by %0d the first spare has role %0d and the second %s been repaired",
             cycle,
             bank_role_of(
                 data
             ),
             repaired ? "has" : "has not"
             ));
  end
  if (get_field(data, "PCS_BANK_STATE_TEST_SEQ") != 1) begin
    tb_error($sformatf(
             "first spare passes with test_seq %0d, expected 1",
             get_field(
                 data, "PCS_BANK_STATE_TEST_SEQ"
             )
             ));
  end
  expect_bank(second_spare, hdr("PCS_ROLE_TESTING"), 1, "retest of the second spare", data);
  check_cam(expected_cam, "after the second spare's repair");
  retest_start = watch_result(retest_watch);
  $display("two_tests: second spare's retest first writes word 0 at %0d, rotation off from %0d",
           retest_start, off_at);
  if (retest_start < 0 || retest_start >= off_at) begin
    tb_error($sformatf(
             "the second spare's retest had not started (%0d) when rotation went off at %0d",
             retest_start,
             off_at
             ));
    finish_two_tests("two_tests");
    return;
  end

  // one exchange: the next test starts on engine 0 early enough that the second spare passes its
  // retest while that test is less than the target offset in
  low = pauses[pauses.size()-1].to - pauses[0].from;
  high = march_end - pauses[0].to;
  target = (low + high) / 2;
  enable_at = channel0_boundary(retest_start + total - target + TwoTestsExchangeMax + 500);
  $display(
      "two_tests: start offsets from %0d to %0d put the second test's first pause in the first test's last march; rotation on at %0d",
      low, high, enable_at);
  wait_until(enable_at - TwoTestsSlot / 2 - 200);
  expect_bank(first_spare, hdr("PCS_ROLE_READY"), -1, "first spare while rotation is off", data);
  commit_rotation(1'b1, enable_at);
  skip = {first_spare, second_spare};
  find_test(skip, 2 * TwoTestsSlot + 10_000, 1'b0, x_bank, seen);
  if (x_bank < 0) begin
    tb_error("no bank entered testing after rotation was turned on");
    finish_two_tests("two_tests");
    return;
  end
  x_watch[0] = watch_word(x_bank, last_word, cycle, last_write);
  x_watch[1] = watch_word(x_bank, next_word, cycle, next_write);
  x_watch[2] = watch_word(x_bank, last_word, cycle, 1'b0);
  wait_under_test(x_bank, 2000, x_engine, x_seen);
  $display("two_tests: bank %0d in testing at %0d, under test on engine %0d at %0d", x_bank, seen,
           x_engine, x_seen);
  if (x_engine != 0) begin
    tb_error($sformatf(
             "bank %0d started on engine %0d while engine 1 held the retest", x_bank, x_engine));
  end
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (get_field(data, "PCS_STATUS_READY") != 0) begin
    tb_error($sformatf("STATUS 0x%08x shows a ready bank after the only exchange", data));
  end

  // rotation off again while that test runs, so that the second spare waits ready after its
  // retest, and on again to start its successor at the target offset less half the spread of
  // the exchange
  commit_rotation(1'b0, channel0_boundary(x_seen + 200));
  if (x_seen + target - TwoTestsExchangeMax / 2 < retest_start + total + 500) begin
    tb_error($sformatf("the first test started at %0d, too early for the target offset", x_seen));
  end
  enable_at = x_seen + target - TwoTestsExchangeMax / 2;
  anchor_channel0(enable_at);
  wait_until(enable_at - TwoTestsSlot / 2 - 200);
  expect_bank(second_spare, hdr("PCS_ROLE_READY"), -1, "second spare while rotation is off", data);
  if (get_field(data, "PCS_BANK_STATE_TEST_SEQ") != 2) begin
    tb_error($sformatf(
             "second spare has test_seq %0d after its retest, expected 2",
             get_field(
                 data, "PCS_BANK_STATE_TEST_SEQ"
             )
             ));
  end
  commit_rotation(1'b1, enable_at);

  // the bank exchanged for the second spare starts on engine 1
  skip = {x_bank, second_spare};
  find_test(skip, TwoTestsExchangeMax + 2000, 1'b0, y_bank, seen);
  if (y_bank < 0) begin
    tb_error("no second bank entered testing");
    finish_two_tests("two_tests");
    return;
  end
  y_watch[0] = watch_word(y_bank, last_word, cycle, last_write);
  y_watch[1] = watch_word(y_bank, next_word, cycle, next_write);
  y_watch[2] = watch_word(y_bank, last_word, cycle, 1'b0);
  wait_under_test(y_bank, 2000, y_engine, y_seen);
  expect_bank(x_bank, hdr("PCS_ROLE_TESTING"), 0, "first test when the second starts", x_state);
  $display(
      "two_tests: bank %0d in testing at %0d, under test on engine %0d at %0d, %0d cycles after bank %0d",
      y_bank, seen, y_engine, y_seen, y_seen - x_seen, x_bank);
  if (y_engine != 1) begin
    tb_error($sformatf(
             "bank %0d started on engine %0d while engine 0 held bank %0d", y_bank, y_engine, x_bank
             ));
  end
  if (y_seen - x_seen < low || y_seen - x_seen > high) begin
    tb_error($sformatf(
             "the tests started %0d cycles apart, outside %0d to %0d", y_seen - x_seen, low, high));
  end

  // the second test's first pause, timed at the memory model while the first test marches:
  // the last write before it, the first access after it and the hold of the last cell written
  deadline = y_seen + pauses[0].to + 20_000;
  while (watch_hit[y_watch[2]] < 0 && cycle < deadline) begin
    wait_cycles(500);
  end
  wait_cycles(2 * ActivityPeriod);
  for (int edge_index = 0; edge_index < 3; edge_index++) begin
    x_pause[edge_index] = watch_result(x_watch[edge_index]);
    y_pause[edge_index] = watch_result(y_watch[edge_index]);
  end
  pause_length = elements[pauses[0].element] >> hdr("PCS_ELEM_PAUSE_LENGTH_SHIFT");
  $display(
      "two_tests: bank %0d quiet from %0d to %0d, word %0d held %0d cycles; bank %0d quiet from %0d to %0d, held %0d; pause element %0d cycles",
      x_bank, x_pause[0], x_pause[1], last_word, x_pause[2] - x_pause[0], y_bank, y_pause[0],
      y_pause[1], y_pause[2] - y_pause[0], pause_length);
  if (y_pause[0] < 0 || y_pause[1] < 0 || y_pause[2] < 0 || x_pause[0] < 0 || x_pause[2] < 0) begin
    tb_error("a pause of the two tests was not seen at the memory model");
  end else begin
    if (x_pause[2] - x_pause[0] < pause_length || y_pause[2] - y_pause[0] < pause_length) begin
      tb_error($sformatf("word %0d read before it was held for %0d cycles", last_word, pause_length
               ));
    end
    // the router's read and write latencies differ by a few cycles at the memory
    if (y_pause[1] - y_pause[0] < pause_length - 16) begin
      tb_error($sformatf(
               "bank %0d quiet for only %0d cycles in its pause", y_bank, y_pause[1] - y_pause[0]));
    end
    check_overlap(y_bank, x_bank, y_pause[0], y_pause[1]);
  end
  expect_bank(x_bank, hdr("PCS_ROLE_TESTING"), 0, "first test after the second's pause", data);
  if (get_field(
          data, "PCS_BANK_STATE_TEST_SEQ"
      ) != get_field(
          x_state, "PCS_BANK_STATE_TEST_SEQ"
      )) begin
    tb_error($sformatf("bank %0d passed a test during the second test's pause", x_bank));
  end
  expect_bank(y_bank, hdr("PCS_ROLE_TESTING"), 1, "second test after its pause", data);

  // both engines pass: the second spare on engine 1, then the first test on engine 0
  deadline = x_seen + total + 20_000;
  do begin
    wait_cycles(500);
    rd(bank_state_reg(x_bank), data);
  end while (bank_role_of(
      data
  ) == hdr(
      "PCS_ROLE_TESTING"
  ) && cycle < deadline);
  tests_done(done);
  $display("two_tests: bank %0d left testing by %0d with role %0d and test_seq %0d, %0d tests done",
           x_bank, cycle, bank_role_of(data), get_field(data, "PCS_BANK_STATE_TEST_SEQ"), done);
  if (bank_role_of(
          data
      ) == hdr(
          "PCS_ROLE_TESTING"
      ) || bank_role_of(
          data
      ) == hdr(
          "PCS_ROLE_RETIRED"
      ) || get_field(
          data, "PCS_BANK_STATE_TEST_SEQ"
      ) != 3) begin
    tb_error($sformatf(
             "bank %0d did not pass as the third test (role %0d, test_seq %0d)",
             x_bank,
             bank_role_of(
                 data
             ),
             get_field(
                 data, "PCS_BANK_STATE_TEST_SEQ"
             )
             ));
  end
  rd(bank_state_reg(second_spare), data);
  if (get_field(data, "PCS_BANK_STATE_TEST_SEQ") != 2) begin
    tb_error($sformatf(
             "second spare has test_seq %0d after its retest, expected 2",
             get_field(
                 data, "PCS_BANK_STATE_TEST_SEQ"
             )
             ));
  end

  // no slot dropped while the tests ran; the flush's last boundary can come before the readout
  // of the one ahead of it has finished, so it is not judged here
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(ch_reg("OVERRUNS", channel), data);
    if (data != 0) begin
      tb_error($sformatf("channel %0d dropped %0d slots", channel, data));
    end
  end
  finish_two_tests("two_tests");
  if (pcs_model_rotation_stat(
          RotTwoUnderTest
      ) == 0 || pcs_model_rotation_stat(
          RotStartsEngine0
      ) == 0 || pcs_model_rotation_stat(
          RotStartsEngine1
      ) == 0) begin
    tb_error("role snapshots never showed two tests in flight on both engines");
  end
endtask
