// fault the next bank that enters testing before its read element reaches the faulty words;
// seventeen words overflow the fail log, so the bank cannot be repaired and is retired
task automatic fail_next_test(input int fault_addr, input int fault_bit, output int victim);
  int unsigned data;
  int armed = -1;
  int watch;
  longint deadline = cycle + 400_000;
  longint hit;
  longint latency;
  pcs_sram_fault_pkg::sram_fault_t fault;

  victim = -1;
  while (victim < 0 && cycle < deadline) begin
    rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
    if (get_field(data, "PCS_ROT_STATUS_ARMED", 1)) begin
      armed = get_field(data, "PCS_ROT_STATUS_ARMED_BANK");
    end
    if (armed >= 0) begin
      rd(bank_state_reg(armed), data);
      if (get_field(data, "PCS_BANK_STATE_ROLE") == hdr("PCS_ROLE_TESTING")) begin
        victim = armed;
      end
    end
  end
  if (victim < 0) begin
    tb_error("no bank entered testing");
    return;
  end
  pcs_march_clear_faults();
  for (int word = fault_addr; word < fault_addr + 17; word++) begin
    fault = pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultStuckAt, word, fault_bit);
    fault.value = 1'b1;
    if (!pcs_sram_fault_pkg::sram_add_fault(victim, fault)) begin
      tb_error("stuck-at fault refused");
    end
    void'(pcs_march_add_fault(MarchStuckAt, word, fault_bit, word, fault_bit, 0, 1, 0));
  end
  if (pcs_march_run() != 0 || pcs_march_first_fail() < fault_addr
      || pcs_march_first_fail() >= fault_addr + 17) begin
    tb_error($sformatf("model does not predict a failure from word %0d", fault_addr));
  end
  watch = watch_word(victim, pcs_march_first_fail(), cycle);
  $display(
      "bank %0d in testing at %0d: stuck-at-1 on words %0d to +16 bit %0d, model expects the first failure at word %0d",
      victim, cycle, fault_addr, fault_bit, pcs_march_first_fail());
  pcs_model_report_add(hdr("PCS_CLASS_MARCH_FAIL"), victim, pcs_march_first_fail(), -1);
  pcs_model_report_add(hdr("PCS_CLASS_RETIRE"), victim, -1, -1);

  do begin
    wait_cycles(50);
    rd(bank_state_reg(victim), data);
  end while (get_field(
      data, "PCS_BANK_STATE_ROLE"
  ) != hdr(
      "PCS_ROLE_RETIRED"
  ) && cycle < deadline);
  hit = watch_result(watch);
  $display("bank %0d retired by %0d, failing word read at %0d", victim, cycle, hit);
  if (get_field(data, "PCS_BANK_STATE_ROLE") != hdr("PCS_ROLE_RETIRED")) begin
    tb_error($sformatf("bank %0d with a stuck-at fault was not retired", victim));
  end
  if (hit < 0) begin
    tb_error("the failing word was never read");
  end else begin
    // counted from the read data leaving the memory, one cycle before the compare at the earliest
    measure_alarm(hit + 1, "march failure", 17, latency);
  end
endtask

task automatic sweep_roles(output int bank_role[NumBanks], output longint read_cycle[NumBanks]);
  int unsigned data;
  for (int bank = 0; bank < NumBanks; bank++) begin
    rd(bank_state_reg(bank), data);
    bank_role[bank]  = get_field(data, "PCS_BANK_STATE_ROLE");
    read_cycle[bank] = cycle;
  end
endtask

task automatic suspect_first();
  int unsigned data;
  int bank[NumChannels];
  int suspect;
  int last_role[NumBanks];
  int now_role[NumBanks];
  longint last_read[NumBanks];
  longint now_read[NumBanks];
  longint left_at[int];
  longint suspect_in_service;
  int ahead[$];
  int armed_then;
  bit suspect_left;
  int readout = hdr("PCS_ROLE_READOUT");
  int testing = hdr("PCS_ROLE_TESTING");
  int seq_before;
  longint deadline;
  longint mask;

  observe_channels(bank);
  suspect = bank[0];
  if (suspect < 0) begin
    tb_error("channel 0 has no accumulate bank");
    return;
  end
  tdc.avoid_word[0] = 200;
  wait_cycles(40);
  mask = two_bit_mask();
  pcs_sram_fault_pkg::sram_flip(suspect, 200, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_hist_flip(0, 200, mask, cycle));
  tdc.schedule_event(cycle + 4, 0, 801);
  wait_cycles(40);
  clear_alarms();
  rd(bank_state_reg(suspect), data);
  seq_before = get_field(data, "PCS_BANK_STATE_TEST_SEQ");
  if (!get_field(data, "PCS_BANK_STATE_SUSPECT", 1)) begin
    tb_error($sformatf(
             "bank %0d not marked suspect after an uncorrectable word, 0x%08x", suspect, data));
  end

  // an arming can last a single cycle, too short for a register read, so the armings are
  // followed by the banks that leave service for testing. Four cycles after the flag is seen,
  // only the bank armed then may still leave service ahead of the suspect bank. A bank counts
  // as ahead only if it was read in testing before the suspect bank was last read in service.
  wait_cycles(4);
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  armed_then = get_field(data, "PCS_ROT_STATUS_ARMED", 1) ?
      get_field(data, "PCS_ROT_STATUS_ARMED_BANK") : -1;
  sweep_roles(last_role, last_read);
  if (last_role[suspect] > readout) begin
    tb_error($sformatf("bank %0d left service before its arming could be checked", suspect));
    return;
  end
  deadline = cycle + 60_000;
  while (!suspect_left && cycle < deadline) begin
    sweep_roles(now_role, now_read);
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (last_role[bank] <= readout && now_role[bank] == testing) begin
        if (bank == suspect) begin
          suspect_left = 1'b1;
          suspect_in_service = last_read[bank];
        end else if (!left_at.exists(bank)) begin
          left_at[bank] = now_read[bank];
        end
      end
    end
    last_role = now_role;
    last_read = now_read;
  end
  foreach (left_at[other]) begin
    if (left_at[other] < suspect_in_service) begin
      ahead.push_back(other);
    end
  end
  $display("suspect bank %0d: left service between %0d and %0d, armed before %0d, ahead %p",
           suspect, suspect_in_service, cycle, armed_then, ahead);
  if (!suspect_left) begin
    tb_error($sformatf("suspect bank %0d never left service for testing", suspect));
  end
  foreach (ahead[index]) begin
    if (ahead[index] != armed_then) begin
      tb_error($sformatf(
               "bank %0d left service ahead of the suspect bank %0d", ahead[index], suspect));
    end
  end
  do begin
    wait_cycles(50);
    rd(bank_state_reg(suspect), data);
  end while (get_field(
      data, "PCS_BANK_STATE_TEST_SEQ"
  ) == seq_before && cycle < deadline);
  if (get_field(data, "PCS_BANK_STATE_SUSPECT", 1)) begin
    tb_error($sformatf("bank %0d still suspect after a passing test, 0x%08x", suspect, data));
  end
  tdc.avoid_word[0] = -1;
endtask

task automatic test_rotation();
  int unsigned data;
  int done_count;
  int victim;
  int passes;
  longint deadline;
  bit all_back;

  init_roles();
  reset_and_init();
  program_short_march();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeBurst, 200);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 100);
  wait_cycles(25_000);
  check_active_program();
  start_sampler(150);

  // every bank through testing and back into service
  deadline = cycle + 300_000;
  do begin
    wait_cycles(2000);
    all_back = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      all_back &= back_in_service[bank];
    end
  end while (!all_back && cycle < deadline);
  tests_done(done_count);
  $display("rotation: at %0d every bank %s back in service, %0d tests done", cycle,
           all_back ? "is" : "is NOT", done_count);
  for (int bank = 0; bank < NumBanks; bank++) begin
    $display("bank %2d: role %0d owner %0d test_seq %0d seen testing %0d back in service %0d", bank,
             role[bank], owner[bank], test_seq[bank], seen_testing[bank], back_in_service[bank]);
    if (!back_in_service[bank]) begin
      tb_error($sformatf("bank %0d never went through testing and back into service", bank));
    end
  end

  // rotation off: once the tests in progress end, nothing is armed or tested
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 0);
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_cycles(20_000);
  tests_done(passes);
  wait_cycles(15_000);
  tests_done(done_count);
  $display("rotation disabled: %0d tests in 15,000 cycles", done_count - passes);
  if (done_count != passes) begin
    tb_error($sformatf("%0d bank tests completed with rotation disabled", done_count - passes));
  end
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_cycles(8000);

  // a bank with an uncorrectable error since its last test is armed first
  suspect_first();

  // a failing spare is retired and rotation goes on with the other
  stop_sampler();
  clear_alarms();
  fail_next_test(1000, 5, victim);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("ALARM_STATUS 0x%02x after the first retirement", data);
  if (!data[hdr(
          "PCS_ALARM_MARCH_FAIL"
      )] || !data[hdr(
          "PCS_ALARM_RETIRE"
      )] || data[hdr(
          "PCS_ALARM_NO_SPARE"
      )]) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x after one retirement", data));
  end
  clear_alarms();
  start_sampler(150);
  tests_done(passes);
  deadline = cycle + 100_000;
  do begin
    wait_cycles(2000);
    tests_done(done_count);
  end while (done_count < passes + 3 && cycle < deadline);
  $display("rotation with one spare: %0d more tests passed", done_count - passes);
  if (done_count < passes + 3) begin
    tb_error("rotation stalled with one spare left");
  end

  // the last spare fails: rotation stops, histogramming goes on
  stop_sampler();
  pcs_model_report_add(hdr("PCS_CLASS_NO_SPARE"), -1, -1, -1);
  fail_next_test(77, 40, victim);
  wait_cycles(100);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("ALARM_STATUS 0x%02x after the last spare failed", data);
  if (!data[hdr("PCS_ALARM_NO_SPARE")] || !data[hdr("PCS_ALARM_RETIRE")]) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x without the no-spare or retire bit", data));
  end
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (!get_field(
          data, "PCS_STATUS_NO_SPARE", 1
      ) || get_field(
          data, "PCS_STATUS_RETIRED"
      ) != 2) begin
    tb_error($sformatf("STATUS 0x%08x after the last spare failed", data));
  end
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  if (!get_field(data, "PCS_ROT_STATUS_NO_SPARE", 1)) begin
    tb_error($sformatf("ROT_STATUS 0x%08x without no_spare", data));
  end
  start_sampler(150);
  wait_cycles(15_000);
  stop_sampler();
  flush();
  check_counters();
  rd(err_count_reg(hdr("PCS_CLASS_MARCH_FAIL")), data);
  if (data != 2) tb_error($sformatf("%0d march_fail reports, expected 2", data));
  rd(err_count_reg(hdr("PCS_CLASS_RETIRE")), data);
  if (data != 2) tb_error($sformatf("%0d retire reports, expected 2", data));
  rd(err_count_reg(hdr("PCS_CLASS_NO_SPARE")), data);
  if (data != 1) tb_error($sformatf("%0d no_spare reports, expected 1", data));
  check_class_counts(32'h10f);
  drain_fifo(passes);
  $display(
      "rotation: %0d stable role snapshots (%0d unstable), %0d exchanges seen, %0d fifo reports",
      snapshots, unstable_snapshots, exchanges_seen, passes);
endtask
