// a pause that leaves time to plant faults once a bank is in testing, then a write and a read
// of every word in the solid background
task automatic program_paused_march(input int pause);
  int unsigned elements[$];
  elements.push_back((pause << hdr("PCS_ELEM_PAUSE_LENGTH_SHIFT")) | (1 << hdr(
                     "PCS_ELEM_PAUSE_SHIFT")));
  elements.push_back(32'h0000_00a0);
  program_march(elements, 1);
endtask

// the march outcome model set to the program read back from the registers
task automatic model_reset_program(output longint total);
  int unsigned elements[$];
  int unsigned control;
  pause_t pauses[$];
  longint march_end;
  read_march_program(elements, control);
  foreach (elements[index]) begin
    pcs_march_element(index, int'(elements[index]));
  end
  pcs_march_control(get_field(control, "PCS_MARCH_CTRL_LAST"), get_field(
                    control, "PCS_MARCH_CTRL_BG_MASK"));
  program_timing(elements, control, pauses, march_end);
  total = march_end + 1024;
endtask

// stuck-at-1 cells in the outcome model alone, or in the memory model too; the first failing word
task automatic predict_failure(input int bank, input int words[$], input int bits[$],
                               input bit to_memory, output int first_fail);
  add_stuck_words(bank, words, bits, to_memory);
  first_fail = pcs_march_run() == 0 ? pcs_march_first_fail() : -1;
  if (first_fail < 0) begin
    tb_error($sformatf("the model predicts that bank %0d passes with its faults", bank));
  end
endtask

task automatic consecutive_words(input int first, input int count, input int fault_bit,
                                 output int words[$], output int bits[$]);
  words.delete();
  bits.delete();
  for (int index = 0; index < count; index++) begin
    words.push_back(first + index);
    bits.push_back(fault_bit);
  end
endtask

task automatic testing_banks(output int banks[$]);
  int unsigned data;
  banks.delete();
  for (int bank = 0; bank < NumBanks; bank++) begin
    rd(bank_state_reg(bank), data);
    if (bank_role_of(data) == hdr("PCS_ROLE_TESTING")) begin
      banks.push_back(bank);
    end
  end
endtask

// the next bank to enter testing
task automatic next_entry(input longint limit, output int bank);
  int skip[$];
  longint seen;
  testing_banks(skip);
  find_test(skip, limit, 1'b0, bank, seen);
  if (bank < 0) begin
    tb_error($sformatf("no bank entered testing within %0d cycles", limit));
  end
endtask

task automatic wait_test_end(input int bank, input longint limit, output int unsigned data);
  longint deadline = cycle + limit;
  do begin
    wait_cycles(64);
    rd(bank_state_reg(bank), data);
  end while (bank_role_of(
      data
  ) == hdr(
      "PCS_ROLE_TESTING"
  ) && cycle < deadline);
endtask

// fifo entries in order, each matched against the model's expected reports
task automatic take_fifo(output int unsigned heads[$]);
  int unsigned head;
  heads.delete();
  forever begin
    rd(hdr("PCS_FIFO_HEAD_OFFSET"), head);
    if (!get_field(head, "PCS_FIFO_HEAD_VALID", 1)) begin
      break;
    end
    heads.push_back(head);
    $display("two_tests: fifo entry %0d: class %0d memory %0d word %0d", heads.size(), get_field(
             head, "PCS_FIFO_HEAD_CLASS"), get_field(head, "PCS_FIFO_HEAD_MEMORY"), get_field(
             head, "PCS_FIFO_HEAD_ADDR"));
    if (!pcs_model_report_take(
            get_field(
                head, "PCS_FIFO_HEAD_CLASS"
            ),
            get_field(
                head, "PCS_FIFO_HEAD_MEMORY"
            ),
            get_field(
                head, "PCS_FIFO_HEAD_ADDR"
            ),
            get_field(
                head, "PCS_FIFO_HEAD_SYNDROME")
        )) begin
      tb_error($sformatf("unexpected fifo report 0x%08x", head));
      pcs_model_report_dump();
    end
    wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
    wait_cycles(4);
    if (heads.size() > 40) begin
      tb_error("fifo does not empty");
      break;
    end
  end
endtask

// every report of class from the first bank comes before every one from the second
function automatic void check_fifo_order(input int unsigned heads[$], input int error_class,
                                         input int first, input int second, input string what);
  int last_first = -1;
  int first_second = -1;
  foreach (heads[index]) begin
    if (get_field(heads[index], "PCS_FIFO_HEAD_CLASS") != error_class) begin
      continue;
    end
    if (get_field(heads[index], "PCS_FIFO_HEAD_MEMORY") == first) begin
      last_first = index;
    end
    if (get_field(heads[index], "PCS_FIFO_HEAD_MEMORY") == second && first_second < 0) begin
      first_second = index;
    end
  end
  $display("two_tests: %s: last of bank %0d at fifo position %0d, first of bank %0d at %0d", what,
           first, last_first, second, first_second);
  if (last_first < 0 || first_second < 0) begin
    tb_error(
        $sformatf(
        "%s: reports of class %0d from banks %0d and %0d missing", what, error_class, first, second
        ));
  end else if (last_first > first_second) begin
    tb_error($sformatf("%s: bank %0d's reports before bank %0d's", what, second, first));
  end
endfunction

// commit the shadow program and wait until a boundary of channel 0 has put it in force
task automatic commit_program(output longint landed);
  int unsigned data;
  longint deadline;
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  deadline = cycle + 20_000;
  do begin
    rd(hdr("PCS_STATUS_OFFSET"), data);
  end while (get_field(
      data, "PCS_STATUS_GLOBAL_PENDING", 1
  ) && cycle < deadline);
  landed = apb.last_done;
  if (get_field(data, "PCS_STATUS_GLOBAL_PENDING", 1)) begin
    tb_error("a program commit stayed pending");
  end
endtask

// the first test to start after a commit has landed, skipping every bank under test just after
// it; its start lies between the two role snapshots around it, so a pass followed by an exchange
// in the next cycle is timed correctly however late the bank is found
task automatic first_start_after(input longint landed, input longint limit, output int bank,
                                 output longint start_low, output longint start_high);
  int unsigned data;
  int skip[$];
  int waits = 0;
  longint seen;
  for (int index = 0; index < NumBanks; index++) begin
    rd(bank_state_reg(index), data);
    if (under_test(data)) begin
      skip.push_back(index);
    end
  end
  find_test(skip, limit, 1'b1, bank, seen);
  // the start is recorded once a role snapshot has seen it
  while (bank >= 0 && pcs_model_rotation_start(
      bank, 1
  ) < landed && waits < 40) begin
    wait_cycles(50);
    waits++;
  end
  start_low  = bank < 0 ? -1 : pcs_model_rotation_start(bank, 0);
  start_high = bank < 0 ? -1 : pcs_model_rotation_start(bank, 1);
  if (bank < 0) begin
    tb_error($sformatf("no test started within %0d cycles of the commit at %0d", limit, landed));
  end else if (start_low < landed - 400) begin
    tb_error($sformatf(
             "bank %0d, first under test after the commit at %0d, started by %0d",
             bank,
             landed,
             start_high
             ));
  end
endtask

// a test started after a commit runs the new program and keeps it when the next commit lands
// in its middle, and the first test started after that one runs the newer program
task automatic check_program_latch(input int short_pause, input int long_pause);
  int unsigned data;
  longint short_cycles = short_pause + 3 * 1024;
  longint long_cycles = long_pause + 3 * 1024;
  longint landed;
  longint boundary;
  longint kept_low;
  longint kept_high;
  longint start_low;
  longint start_high;
  int kept;
  int bank;
  int bank_engine;

  // the long program in force, and the first test started after it
  program_paused_march(long_pause);
  commit_program(landed);
  first_start_after(landed, 3 * long_cycles, kept, kept_low, kept_high);
  if (kept < 0) begin
    return;
  end

  // the short program lands at a boundary of channel 0 inside that test
  program_paused_march(short_pause);
  while (tdc.next_slot[0] < kept_high + 300 || tdc.next_slot[0] - cycle < 400) begin
    wait_cycles(100);
  end
  boundary = tdc.next_slot[0];
  if (boundary + 1000 > kept_low + long_cycles) begin
    tb_error($sformatf("the boundary at %0d is too late for the test of bank %0d", boundary, kept));
  end
  wait_until(boundary - 300);
  commit_program(landed);
  wait_test_end(kept, 2 * long_cycles, data);
  $display(
      "two_tests_repair: bank %0d started between %0d and %0d with a program of %0d cycles, a program of %0d cycles in force at %0d (seen %0d), over by %0d",
      kept, kept_low, kept_high, long_cycles, short_cycles, boundary, landed, cycle);
  if (cycle - kept_low < long_cycles - 500) begin
    tb_error($sformatf(
             "bank %0d, under test when the program changed, did not keep its program", kept));
  end

  // the first test started after the short program came in force runs it
  first_start_after(landed, 2 * long_cycles, bank, start_low, start_high);
  if (bank >= 0) begin
    rd(bank_state_reg(bank), data);
    bank_engine = test_engine(data);
    wait_test_end(bank, 2 * long_cycles, data);
    $display(
        "two_tests_repair: bank %0d under test on engine %0d, started between %0d and %0d, over by %0d",
        bank, bank_engine, start_low, start_high, cycle);
    if (cycle - start_high > short_cycles + 1000) begin
      tb_error($sformatf("bank %0d, started after the program changed, ran the old program", bank));
    end
  end
endtask

// longer than the short program's leading pause, so a retest that started is seen at the memory
localparam int RetestHold = 12_000;

task automatic moderate_traffic();
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.burst_max[channel] = 8;
    tdc.set_mode(channel, ModeBurst, 300);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 300);
endtask

task automatic test_two_tests_repair();
  int first_spare = 2 * NumChannels;
  int second_spare = first_spare + 1;
  int first_words[$] = '{40, 700};
  int first_bits[$] = '{3, 50};
  int second_words[$] = '{100, 300, 900};
  int second_bits[$] = '{12, 33, 54};
  int words[$];
  int bits[$];
  int expected_cam[$];
  int unsigned heads[$];
  int unsigned data;
  int first_fail;
  int engine[2];
  int repairs;
  bit [1:0] covered;
  int bank;
  int bank_engine;
  int retired_bank;
  int last_bank;
  int done;
  int done_before;
  longint total;
  longint seen;
  longint deadline;
  longint starts[2];
  longint accesses[2];
  longint landed;
  bit ok;

  init_roles();
  @(negedge clk);
  // faults on both spares, so that both first tests fail and end together
  add_stuck_words(first_spare, first_words, first_bits);
  add_stuck_words(second_spare, second_words, second_bits);
  reset_and_init();
  pcs_model_cam_open(1);
  model_reset_program(total);
  predict_failure(first_spare, first_words, first_bits, 1'b0, first_fail);
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), first_spare, first_fail, -1);
  predict_failure(second_spare, second_words, second_bits, 1'b0, first_fail);
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), second_spare, first_fail, -1);
  foreach (first_words[index]) begin
    pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), first_spare, first_words[index], -1);
    expected_cam.push_back(first_spare * 1024 + first_words[index]);
  end
  foreach (second_words[index]) begin
    pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), second_spare, second_words[index], -1);
    expected_cam.push_back(second_spare * 1024 + second_words[index]);
  end
  repairs = expected_cam.size();

  // every later test, retests included, runs the short program
  program_paused_march(3000);
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  moderate_traffic();
  start_sampler(150);

  // both spares fail in the same cycle, and the allocator takes engine 0's failure first
  wait_under_test(first_spare, 20_000, engine[0], seen);
  wait_under_test(second_spare, 2_000, engine[1], seen);
  $display("two_tests_repair: spares under test on engines %0d and %0d", engine[0], engine[1]);
  if (engine[0] != 0 || engine[1] != 1) begin
    tb_error($sformatf(
             "spares under test on engines %0d and %0d, expected 0 and 1", engine[0], engine[1]));
  end

  // rotation off before the first tests end: both failures still go to the allocator, and the
  // retests wait until rotation is on again
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 0);
  commit_program(landed);
  wait_count(hdr("PCS_CLASS_REPAIR"), repairs, total + 40_000, ok);
  $display("two_tests_repair: %0d repairs by %0d", ok ? repairs : 0, cycle);
  if (!ok) begin
    tb_error("the spares were not both repaired after their first tests");
  end
  expect_bank(first_spare, hdr("PCS_ROLE_TESTING"), 0, "retest of the first spare", data);
  expect_bank(second_spare, hdr("PCS_ROLE_TESTING"), 1, "retest of the second spare", data);
  take_fifo(heads);
  check_fifo_order(heads, hdr("PCS_CLASS_REPAIR"), first_spare, second_spare,
                   "repairs of two failures ended together");
  check_cam(expected_cam, "after both repairs");
  for (int spare = 0; spare < 2; spare++) begin
    accesses[spare] = reads[first_spare+spare] + writes[first_spare+spare];
  end
  wait_cycles(RetestHold);
  for (int spare = 0; spare < 2; spare++) begin
    longint now = reads[first_spare+spare] + writes[first_spare+spare];
    $display("two_tests_repair: spare %0d accessed %0d times in %0d cycles with rotation off",
             first_spare + spare, now - accesses[spare], RetestHold);
    if (now != accesses[spare]) begin
      tb_error($sformatf(
               "the retest of bank %0d started while rotation was off", first_spare + spare));
    end
  end
  expect_bank(first_spare, hdr("PCS_ROLE_TESTING"), 0, "held retest of the first spare", data);
  expect_bank(second_spare, hdr("PCS_ROLE_TESTING"), 1, "held retest of the second spare", data);
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  commit_program(landed);
  $display("two_tests_repair: rotation on from %0d", landed);

  // both retests pass on their own engines
  wait_test_end(first_spare, 40_000, data);
  if (bank_role_of(
          data
      ) == hdr(
          "PCS_ROLE_TESTING"
      ) || bank_role_of(
          data
      ) == hdr(
          "PCS_ROLE_RETIRED"
      )) begin
    tb_error($sformatf("first spare's retest did not pass (role %0d)", bank_role_of(data)));
  end
  wait_test_end(second_spare, 40_000, data);
  if (bank_role_of(
          data
      ) == hdr(
          "PCS_ROLE_TESTING"
      ) || bank_role_of(
          data
      ) == hdr(
          "PCS_ROLE_RETIRED"
      )) begin
    tb_error($sformatf("second spare's retest did not pass (role %0d)", bank_role_of(data)));
  end
  tests_done(done);
  $display("two_tests_repair: retests passed by %0d, %0d tests done", cycle, done);

  // rotation with the short program keeps both engines busy
  starts[0] = pcs_model_rotation_stat(RotStartsEngine0);
  starts[1] = pcs_model_rotation_stat(RotStartsEngine1);
  done_before = done;
  deadline = cycle + 120_000;
  do begin
    wait_cycles(2000);
    tests_done(done);
  end while ((done < done_before + 6 || pcs_model_rotation_stat(
      RotStartsEngine0
  ) < starts[0] + 2 || pcs_model_rotation_stat(
      RotStartsEngine1
  ) < starts[1] + 2) && cycle < deadline);
  print_rotation_stats("two_tests_repair");
  if (done < done_before + 6) begin
    tb_error($sformatf("only %0d tests passed in rotation", done - done_before));
  end

  check_program_latch(3000, 12_000);

  // a failing bank on each engine, repaired and retested on the engine that found it; faults
  // are planted during the leading pause once the engine is known
  covered = 0;
  for (int attempt = 0; attempt < 12 && covered != 3; attempt++) begin
    next_entry(30_000, bank);
    if (bank < 0) begin
      break;
    end
    wait_under_test(bank, 8000, bank_engine, seen);
    if (bank_engine >= 0 && covered[bank_engine]) begin
      wait_test_end(bank, 30_000, data);
      continue;
    end
    if (bank_engine < 0) begin
      tb_error($sformatf("bank %0d in testing was never under test", bank));
    end
    words = {150 + 60 * attempt, (600 + 60 * attempt) % 1024};
    bits  = {7 + attempt, 40 - attempt};
    predict_failure(bank, words, bits, 1'b1, first_fail);
    pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), bank, first_fail, -1);
    foreach (words[index]) begin
      pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), bank, words[index], -1);
      expected_cam.push_back(bank * 1024 + words[index]);
    end
    repairs += words.size();
    wait_count(hdr("PCS_CLASS_REPAIR"), repairs, 30_000, ok);
    $display("two_tests_repair: bank %0d under test on engine %0d from %0d, repaired %0d by %0d",
             bank, bank_engine, seen, ok, cycle);
    if (!ok) begin
      tb_error($sformatf("bank %0d was not repaired", bank));
      break;
    end
    expect_bank(bank, hdr("PCS_ROLE_TESTING"), bank_engine, "retest after a repair", data);
    wait_test_end(bank, 30_000, data);
    if (bank_role_of(
            data
        ) == hdr(
            "PCS_ROLE_TESTING"
        ) || bank_role_of(
            data
        ) == hdr(
            "PCS_ROLE_RETIRED"
        )) begin
      tb_error($sformatf("bank %0d's retest did not pass (role %0d)", bank, bank_role_of(data)));
    end
    if (bank_engine < 0) begin
      break;
    end
    covered[bank_engine] = 1'b1;
  end
  if (covered != 3) begin
    tb_error($sformatf("repairs were seen only on engines 0x%0x", covered));
  end
  check_cam(expected_cam, "after the repairs in rotation");

  // a spare whose fail log overflows is retired, and rotation goes on with one spare
  consecutive_words(800, 17, 5, words, bits);
  next_entry(30_000, retired_bank);
  if (retired_bank >= 0) begin
    predict_failure(retired_bank, words, bits, 1'b1, first_fail);
    pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), retired_bank, first_fail, -1);
    pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), retired_bank, 0, -1);
    wait_role(retired_bank, hdr("PCS_ROLE_RETIRED"), 30_000, ok);
    $display("two_tests_repair: bank %0d retired %0d by %0d", retired_bank, ok, cycle);
    if (!ok) begin
      tb_error($sformatf("bank %0d with 17 failing words was not retired", retired_bank));
    end
    for (int index = expected_cam.size() - 1; index >= 0; index--) begin
      if (expected_cam[index] / 1024 == retired_bank) begin
        expected_cam.delete(index);
      end
    end
    check_cam(expected_cam, "after the retirement");
  end

  // with both engines free, engine 0 takes every test of the last spare
  tests_done(done_before);
  deadline = cycle + 30_000;
  do begin
    wait_cycles(500);
    tests_done(done);
  end while (done == done_before && cycle < deadline);
  for (int round = 0; round < 2; round++) begin
    next_entry(30_000, bank);
    if (bank < 0) begin
      break;
    end
    wait_under_test(bank, 4000, bank_engine, seen);
    $display("two_tests_repair: one spare left, bank %0d under test on engine %0d", bank,
             bank_engine);
    if (bank_engine != 0) begin
      tb_error($sformatf("bank %0d started on engine %0d with both engines free", bank, bank_engine
               ));
    end
    wait_test_end(bank, 30_000, data);
  end

  // the last spare fails: rotation stops, the alarm says so and histogramming goes on
  clear_alarms();
  consecutive_words(200, 17, 40, words, bits);
  next_entry(30_000, last_bank);
  if (last_bank >= 0) begin
    predict_failure(last_bank, words, bits, 1'b1, first_fail);
    pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), last_bank, first_fail, -1);
    pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), last_bank, 0, -1);
    pcs_model_expect_report(hdr("PCS_CLASS_NO_SPARE"), 0, 0, -1);
    wait_under_test(last_bank, 4000, bank_engine, seen);
    if (bank_engine != 0) begin
      tb_error($sformatf(
               "last spare %0d started on engine %0d with both engines free", last_bank, bank_engine
               ));
    end
    wait_role(last_bank, hdr("PCS_ROLE_RETIRED"), 30_000, ok);
    if (!ok) begin
      tb_error($sformatf("last spare %0d was not retired", last_bank));
    end
  end
  wait_cycles(100);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("two_tests_repair: ALARM_STATUS 0x%02x after the last spare failed", data);
  if (!data[hdr(
          "PCS_ALARM_MARCH_FAIL"
      )] || !data[hdr(
          "PCS_ALARM_RETIRE"
      )] || !data[hdr(
          "PCS_ALARM_NO_SPARE"
      )]) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x without march_fail, retire or no_spare", data));
  end
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (!get_field(
          data, "PCS_STATUS_NO_SPARE", 1
      ) || get_field(
          data, "PCS_STATUS_RETIRED"
      ) != 2 || get_field(
          data, "PCS_STATUS_TESTING"
      ) != 0) begin
    tb_error($sformatf("STATUS 0x%08x after the last spare failed", data));
  end
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  if (!get_field(data, "PCS_ROT_STATUS_NO_SPARE", 1)) begin
    tb_error($sformatf("ROT_STATUS 0x%08x without no_spare", data));
  end
  tests_done(done_before);
  wait_cycles(15_000);
  tests_done(done);
  if (done != done_before) begin
    tb_error($sformatf("%0d tests passed with no spare left", done - done_before));
  end
  finish_two_tests("two_tests_repair");
endtask
