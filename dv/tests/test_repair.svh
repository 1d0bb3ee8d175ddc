// valid CAM entries as bank * 1024 + word, and the free count, checked against each other
task automatic read_cam(output int entries[$], output int free);
  int unsigned data;
  entries.delete();
  for (int entry = 0; entry < hdr("PCS_CAM_ENTRIES"); entry++) begin
    rd(hdr("PCS_CAM_ENTRY_BASE") + entry * hdr("PCS_CAM_ENTRY_STRIDE"), data);
    if (get_field(data, "PCS_CAM_ENTRY_VALID", 1)) begin
      entries.push_back(get_field(data, "PCS_CAM_ENTRY_BANK") * 1024 + get_field(
                        data, "PCS_CAM_ENTRY_WORD"));
    end
  end
  rd(hdr("PCS_CAM_STATUS_OFFSET"), data);
  free = get_field(data, "PCS_CAM_STATUS_FREE");
  if (free + entries.size() != hdr("PCS_CAM_ENTRIES")) begin
    tb_error($sformatf("CAM_STATUS shows %0d free entries with %0d valid", free, entries.size()));
  end
endtask

task automatic check_cam(input int expected[$], input string when);
  int entries[$];
  int free;
  bit same;
  read_cam(entries, free);
  entries.sort();
  expected.sort();
  $display("repair: %s: %0d free CAM entries, %0d valid", when, free, entries.size());
  foreach (entries[index]) begin
    $display("repair:   entry bank %0d word %0d", entries[index] / 1024, entries[index] % 1024);
  end
  same = entries.size() == expected.size();
  for (int index = 0; same && index < entries.size(); index++) begin
    same = entries[index] == expected[index];
  end
  if (!same) begin
    tb_error($sformatf(
             "%s: CAM holds %0d entries, %0d expected", when, entries.size(), expected.size()));
  end
endtask

task automatic print_rotation(input string when);
  int unsigned data;
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  $display("repair: %s: ROT_STATUS 0x%08x", when, data);
  for (int bank = 0; bank < NumBanks; bank++) begin
    rd(bank_state_reg(bank), data);
    $display("repair:   BANK_STATE[%0d] 0x%08x role %0d owner %0d test_seq %0d", bank, data,
             get_field(data, "PCS_BANK_STATE_ROLE"), get_field(data, "PCS_BANK_STATE_OWNER"),
             get_field(data, "PCS_BANK_STATE_TEST_SEQ"));
  end
  for (int error_class = 4; error_class <= 9; error_class++) begin
    rd(err_count_reg(error_class), data);
    $display("repair:   ERR_COUNT[%0d] %0d", error_class, data);
  end
  rd(hdr("PCS_CAM_STATUS_OFFSET"), data);
  $display("repair:   CAM_STATUS 0x%08x", data);
  for (int entry = 0; entry < hdr("PCS_CAM_ENTRIES"); entry++) begin
    rd(hdr("PCS_CAM_ENTRY_BASE") + entry * hdr("PCS_CAM_ENTRY_STRIDE"), data);
    $display("repair:   CAM_ENTRY[%0d] valid %0d bank %0d word %0d", entry, data[0], get_field(
             data, "PCS_CAM_ENTRY_BANK"), get_field(data, "PCS_CAM_ENTRY_WORD"));
  end
endtask

// fifo contents, printed without matching
task automatic print_fifo();
  int unsigned head;
  for (int count = 0; count < 40; count++) begin
    rd(hdr("PCS_FIFO_HEAD_OFFSET"), head);
    if (!get_field(head, "PCS_FIFO_HEAD_VALID", 1)) begin
      break;
    end
    $display("repair:   fifo: class %0d memory %0d word %0d", get_field(head, "PCS_FIFO_HEAD_CLASS"
             ), get_field(head, "PCS_FIFO_HEAD_MEMORY"), get_field(head, "PCS_FIFO_HEAD_ADDR"));
    wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
  end
endtask

task automatic bank_role(input int bank, output int bank_role_now, output int bank_owner);
  int unsigned data;
  rd(bank_state_reg(bank), data);
  bank_role_now = get_field(data, "PCS_BANK_STATE_ROLE");
  bank_owner = get_field(data, "PCS_BANK_STATE_OWNER");
endtask

// stuck-at-1 cells in the memory model and in the march outcome model, or in the latter alone
task automatic add_stuck_words(input int bank, input int words[$], input int bits[$],
                               input bit to_memory = 1'b1);
  pcs_march_clear_faults();
  foreach (words[index]) begin
    pcs_sram_fault_pkg::sram_fault_t fault;
    fault =
        pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultStuckAt, words[index], bits[index]);
    fault.value = 1'b1;
    if (to_memory && !pcs_sram_fault_pkg::sram_add_fault(bank, fault)) begin
      tb_error("stuck-at fault refused");
    end
    void'(pcs_march_add_fault(
        MarchStuckAt, words[index], bits[index], words[index], bits[index], 0, 1, 0
    ));
  end
endtask

// the next bank to enter testing, found through the armed bank
task automatic next_tested_bank(output int bank, input longint limit);
  int unsigned data;
  int armed = -1;
  longint deadline = cycle + limit;
  bank = -1;
  while (bank < 0 && cycle < deadline) begin
    rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
    if (get_field(data, "PCS_ROT_STATUS_ARMED", 1)) begin
      armed = get_field(data, "PCS_ROT_STATUS_ARMED_BANK");
    end
    if (armed >= 0) begin
      rd(bank_state_reg(armed), data);
      if (get_field(data, "PCS_BANK_STATE_ROLE") == hdr("PCS_ROLE_TESTING")) begin
        bank = armed;
      end
    end
  end
endtask

task automatic wait_role(input int bank, input int wanted, input longint limit, output bit seen);
  int now;
  int owner_now;
  longint deadline = cycle + limit;
  do begin
    bank_role(bank, now, owner_now);
    if (now != wanted) begin
      wait_cycles(32);
    end
  end while (now != wanted && cycle < deadline);
  seen = now == wanted;
endtask

task automatic wait_count(input int error_class, input int wanted, input longint limit,
                          output bit seen);
  int unsigned data;
  longint deadline = cycle + limit;
  do begin
    rd(err_count_reg(error_class), data);
    if (data < wanted) begin
      wait_cycles(32);
    end
  end while (data < wanted && cycle < deadline);
  seen = data >= wanted;
endtask

task automatic test_repair();
  int spare = NumBanks - 1;
  int spare_words[$] = '{3, 130, 517, 800, 1023};
  int spare_bits[$] = '{1, 17, 30, 44, 54};
  int many_words[$];
  int many_bits[$];
  int expected_cam[$];
  int words_c[$] = '{200, 300};
  int bits_c[$] = '{9, 48};
  int late_word[$] = '{900};
  int late_bit[$] = '{22};
  int bank_b;
  int bank_c;
  int now;
  int owner_now;
  int free;
  int popped;
  int hits;
  int unsigned data;
  bit seen;
  longint seen_at;
  longint latency;
  longint deadline;
  int watch;
  int entries[$];
  longint reset_program_cycles;

  init_roles();
  @(negedge clk);
  add_stuck_words(spare, spare_words, spare_bits);
  reset_and_init();
  pcs_model_cam_open(1);
  // the spare's first test runs the reset program, which both engines latch at reset
  model_reset_program(reset_program_cycles);
  if (pcs_march_run() != 0 || pcs_march_first_fail() != 3) begin
    tb_error("model does not predict a failure at word 3");
  end
  foreach (spare_words[index]) begin
    int single[$];
    int single_bit[$];
    single.push_back(spare_words[index]);
    single_bit.push_back(spare_bits[index]);
    add_stuck_words(spare, single, single_bit, 1'b0);
    if (pcs_march_run() != 0) begin
      tb_error($sformatf("model does not detect the fault on word %0d", spare_words[index]));
    end
  end
  program_short_march();
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), spare, 3, -1);
  foreach (spare_words[index]) begin
    pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), spare, spare_words[index], -1);
    expected_cam.push_back(spare * 1024 + spare_words[index]);
  end
  $display("repair: bank %0d starts in testing with stuck-at-1 cells on %0d words", spare,
           spare_words.size());

  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.set_mode(channel, ModeUniform, 100);
  end
  begin_slots(cycle + 20, 8000, 1'b0, 100);
  axis.always_ready();

  // failed test, one entry per failing word, a passing retest
  deadline = cycle + 250_000;
  do begin
    wait_count(hdr("PCS_CLASS_REPAIR"), spare_words.size(), 2000, seen);
    bank_role(spare, now, owner_now);
  end while (!seen && now != hdr(
      "PCS_ROLE_RETIRED"
  ) && cycle < deadline);
  $display("repair: %0d repair reports by %0d", seen ? spare_words.size() : 0, cycle);
  if (!seen) begin
    rd(err_count_reg(hdr("PCS_CLASS_MARCH_FAIL")), data);
    tb_error($sformatf(
             "no repair of bank %0d: %0d march_fail reports, bank role %0d", spare, data, now));
    return;
  end
  check_cam(expected_cam, "after the first repair");
  deadline = cycle + 100_000;
  do begin
    bank_role(spare, now, owner_now);
    wait_cycles(64);
  end while ((now == hdr(
      "PCS_ROLE_TESTING"
  )) && cycle < deadline);
  $display("repair: bank %0d leaves testing with role %0d at %0d", spare, now, cycle);
  if (now == hdr("PCS_ROLE_RETIRED") || now == hdr("PCS_ROLE_TESTING")) begin
    tb_error($sformatf("repaired bank %0d did not pass its retest (role %0d)", spare, now));
    return;
  end

  // in service: hits on every repaired word, read out and cleared through the CAM
  deadline = cycle + 200_000;
  while (hits < 2 && cycle < deadline) begin
    bank_role(spare, now, owner_now);
    if (now == hdr("PCS_ROLE_ACCUMULATE") && tdc.next_slot[owner_now] > cycle + 1000) begin
      longint at = cycle + 8;
      longint boundary = tdc.next_slot[owner_now];
      foreach (spare_words[index]) begin
        for (int burst = 0; burst < 3 + index; burst++) begin
          tdc.schedule_event(at, owner_now, spare_words[index] * 4 + (burst + hits) % 4);
          at++;
        end
        at += 3;
      end
      $display("repair: bank %0d accumulates for channel %0d: %0d hits on repaired words at %0d",
               spare, owner_now, at - cycle, cycle);
      hits++;
      wait_until(boundary + 100);
    end else begin
      wait_cycles(200);
    end
  end
  if (hits < 2) begin
    tb_error($sformatf("bank %0d never served twice as accumulate bank", spare));
  end

  // more failing words than free entries: retired, nothing allocated
  clear_alarms();
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), 1 << hdr("PCS_ALARM_RETIRE"));
  next_tested_bank(bank_b, 100_000);
  if (bank_b < 0) begin
    tb_error("no bank entered testing");
    return;
  end
  for (int index = 0; index < 12; index++) begin
    many_words.push_back(101 + 70 * index);
    many_bits.push_back((index * 4) % 55);
  end
  print_rotation($sformatf("bank %0d entered testing", bank_b));
  add_stuck_words(bank_b, many_words, many_bits);
  if (pcs_march_run() != 0 || pcs_march_first_fail() != 101) begin
    tb_error("model does not predict a failure at word 101");
  end
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), bank_b, 101, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), bank_b, 0, -1);
  watch = watch_word(bank_b, 1022, cycle);
  $display("repair: bank %0d in testing at %0d with 12 failing words, %0d entries free", bank_b,
           cycle, hdr("PCS_CAM_ENTRIES") - expected_cam.size());
  wait_role(bank_b, hdr("PCS_ROLE_RETIRED"), 100_000, seen);
  seen_at = apb.last_done;
  if (!seen) begin
    print_rotation("no retirement");
    print_fifo();
    tb_error($sformatf("bank %0d with 12 failing words was not retired", bank_b));
    return;
  end
  begin
    longint last_read = watch_result(watch);
    longint rise = safety.fault_from(last_read);
    $display(
        "repair: bank %0d retired, seen at %0d; last march read %0d, fault_o at %0d (%0d cycles after it)",
        bank_b, seen_at, last_read, rise, rise - last_read);
  end
  measure_alarm(seen_at, "retirement, counted from the role read showing it", 16, latency);
  // a retired bank's own entries are freed
  for (int index = expected_cam.size() - 1; index >= 0; index--) begin
    if (expected_cam[index] / 1024 == bank_b) begin
      expected_cam.delete(index);
    end
  end
  check_cam(expected_cam, "after the retirement");
  clear_alarms();
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), 32'hff);

  // a repaired bank failing its retest: retired and its entries freed, no spare left
  next_tested_bank(bank_c, 100_000);
  if (bank_c < 0) begin
    tb_error("no bank entered testing");
    return;
  end
  add_stuck_words(bank_c, words_c, bits_c);
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), bank_c, words_c[0], -1);
  foreach (words_c[index]) begin
    pcs_model_expect_report(hdr("PCS_CLASS_REPAIR"), bank_c, words_c[index], -1);
  end
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), bank_c, late_word[0], -1);
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), bank_c, 0, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_NO_SPARE"), 0, 0, -1);
  deadline = cycle + 60_000;
  do begin
    rd(hdr("PCS_CAM_STATUS_OFFSET"), data);
    free = get_field(data, "PCS_CAM_STATUS_FREE");
  end while (free != hdr(
      "PCS_CAM_ENTRIES"
  ) - expected_cam.size() - words_c.size() && cycle < deadline);
  if (cycle >= deadline) begin
    print_rotation("no repair");
    tb_error($sformatf("bank %0d was not repaired (CAM_STATUS free %0d)", bank_c, free));
    return;
  end
  begin
    pcs_sram_fault_pkg::sram_fault_t fault;
    fault =
        pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultStuckAt, late_word[0], late_bit[0]);
    fault.value = 1'b1;
    void'(pcs_sram_fault_pkg::sram_add_fault(bank_c, fault));
  end
  $display("repair: bank %0d repaired at %0d, a new stuck-at cell on word %0d for its retest",
           bank_c, cycle, late_word[0]);
  foreach (words_c[index]) begin
    expected_cam.push_back(bank_c * 1024 + words_c[index]);
  end
  check_cam(expected_cam, "during the retest");
  wait_role(bank_c, hdr("PCS_ROLE_RETIRED"), 100_000, seen);
  if (!seen) begin
    print_rotation("no retirement");
    print_fifo();
    tb_error($sformatf("bank %0d failing its retest was not retired", bank_c));
    return;
  end
  wait_cycles(50);
  // every entry of the retired bank is freed, also those of an earlier repair when the armed bank
  // was the first spare
  for (int index = expected_cam.size() - 1; index >= 0; index--) begin
    if (expected_cam[index] / 1024 == bank_c) begin
      expected_cam.delete(index);
    end
  end
  check_cam(expected_cam, "after the retest failed");
  rd(hdr("PCS_STATUS_OFFSET"), data);
  $display("repair: STATUS 0x%08x", data);
  if (!get_field(
          data, "PCS_STATUS_NO_SPARE", 1
      ) || get_field(
          data, "PCS_STATUS_RETIRED"
      ) != 2) begin
    tb_error($sformatf("STATUS 0x%08x, expected no_spare and two retired banks", data));
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("repair: ALARM_STATUS 0x%02x", data);
  if (!data[hdr(
          "PCS_ALARM_MARCH_FAIL"
      )] || !data[hdr(
          "PCS_ALARM_RETIRE"
      )] || !data[hdr(
          "PCS_ALARM_NO_SPARE"
      )]) begin
    tb_error("march_fail, retire or no_spare alarm missing");
  end

  // histogramming goes on, the repaired bank still exact
  wait_cycles(20_000);
  flush();
  check_counters();
  check_class_counts(32'h3ff);
  drain_fifo(popped);
  $display("repair: %0d fifo reports matched the model", popped);
endtask
