// retired banks switched off at boot and at runtime, and switched on again without a check when
// gating of retired banks is turned off
localparam int PwrRetiredRowBank = 6;
localparam int PwrDeadBank = 3;

// the request of a bank once it has the value, within limit cycles; the cycle of its edge
task automatic expect_request(input int bank, input bit value, input longint limit,
                              input string what, output longint at);
  wait_pin_request(bank, value, limit, at);
  if (at < 0) begin
    tb_error($sformatf("%s: request of bank %0d not %0d within %0d cycles", what, bank, value,
                       limit));
  end
endtask

// no access to a bank for a while
task automatic expect_untouched(input int bank, input longint cycles, input string what);
  longint accesses = reads[bank] + writes[bank];
  wait_cycles(cycles);
  if (reads[bank] + writes[bank] != accesses) begin
    tb_error($sformatf("%s: bank %0d accessed %0d times", what, bank,
                       reads[bank] + writes[bank] - accesses));
  end
endtask

task automatic test_pwr_retired_off();
  int rows[3] = '{2, 9, 27};
  int unsigned data;
  int victim;
  int popped;
  bank_power_t value;
  longint test_seen = -1;
  longint at;
  longint landed;
  logic [63:0] retired;

  // boot with the boot test: bank 6 fails on three rows and is retired, bank 3 does not come up
  init_roles();
  pcs_model_power_track(1);
  pwr_count_pins();
  @(negedge clk);
  power_defaults();
  power_clear_stats();
  fuse_defaults();
  foreach (rows[index]) begin
    boot_row_stuck(PwrRetiredRowBank, rows[index], index % 2);
  end
  power_high_at_reset(PwrDeadBank, 2 * BootPowerCycles);
  boot_test = 1'b1;
  apply_reset(4);
  fork
    poll_boot_status(400);
  join_none
  wait_init(-1);
  pcs_boot_print();
  pcs_boot_expect_reports();
  wait_cycles(300);
  check_boot_outcome("pwr_retired_off", 1'b0, 1'b1);
  foreach (boot_samples[index]) begin
    if (boot_samples[index].phase == BootPhaseTest) begin
      test_seen = boot_samples[index].done;
    end
  end
  read_boot_retired(retired);
  $display("pwr_retired_off: BOOT_RETIRED 0x%0x, boot test last seen at %0d, boot_done_o at %0d",
           retired, test_seen, boot_done_cycle);
  if (!retired[PwrRetiredRowBank] || !retired[PwrDeadBank]) begin
    tb_error($sformatf("BOOT_RETIRED 0x%0x without banks %0d and %0d", retired, PwrRetiredRowBank,
                       PwrDeadBank));
  end

  // the bank retired by its test is switched off from the cycle after role assignment
  at = pwr_edge_at(PwrRetiredRowBank, PwrLogRequest, 1'b1, release_cycle);
  $display("pwr_retired_off: bank %0d switched off at %0d", PwrRetiredRowBank, at);
  if (at < 0 || at < test_seen - PwrReadSlack || at > boot_done_cycle + 8) begin
    tb_error($sformatf("bank %0d retired at boot switched off at %0d, boot test seen at %0d, boot_done_o at %0d",
                       PwrRetiredRowBank, at, test_seen, boot_done_cycle));
  end
  if (bank_pwr_ret[PwrRetiredRowBank] !== 1'b0) begin
    tb_error($sformatf("bank %0d switched off in retention mode", PwrRetiredRowBank));
  end
  wait_pin_ack(PwrRetiredRowBank, 1'b1, 2000, at);
  wait_cycles(8);
  expect_power_state(PwrRetiredRowBank, PowerOff, 1'b0, "pwr_retired_off after boot");
  read_bank_power(PwrRetiredRowBank, value);
  if (value.want != WantOff || value.retention) begin
    tb_error($sformatf("BANK_POWER[%0d] 0x%03x for a retired bank switched off",
                       PwrRetiredRowBank, value.raw));
  end

  // the bank that did not come up keeps its request low
  if (pwr_edge_at(PwrDeadBank, PwrLogRequest, 1'b1, release_cycle) >= 0) begin
    tb_error($sformatf("bank %0d, which did not come up, was switched off", PwrDeadBank));
  end
  expect_power_state(PwrDeadBank, PowerOn, 1'b1, "pwr_retired_off, bank that did not come up");
  expect_power_retire(PwrDeadBank, PowerErrBoot);

  // gating of retired banks off and on again: switched on without an access, then off
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  pwr_full_traffic(PwrSlot);
  pwr_commit_live(0, 0, PwrTimeoutReset, landed);
  expect_request(PwrRetiredRowBank, 1'b0, 200, "gate_retired off", at);
  $display("pwr_retired_off: gate_retired off from %0d, bank %0d switched on at %0d", landed,
           PwrRetiredRowBank, at);
  wait_pin_ack(PwrRetiredRowBank, 1'b0, 2000, at);
  expect_untouched(PwrRetiredRowBank, 4000, "retired bank switched on");
  expect_power_state(PwrRetiredRowBank, PowerOn, 1'b0, "pwr_retired_off, gate_retired off");
  if (pwr_edge_at(PwrDeadBank, PwrLogRequest, 1'b1, release_cycle) >= 0) begin
    tb_error($sformatf("bank %0d, which did not come up, was switched", PwrDeadBank));
  end
  pwr_commit_live(pwr_ctrl(1'b0, 1'b1), 0, PwrTimeoutReset, landed);
  expect_request(PwrRetiredRowBank, 1'b1, 200, "gate_retired on", at);
  $display("pwr_retired_off: gate_retired on from %0d, bank %0d switched off at %0d", landed,
           PwrRetiredRowBank, at);
  expect_untouched(PwrRetiredRowBank, 2000, "retired bank switched off");
  pwr_check_counts("pwr_retired_off at boot", 0, 1);
  pwr_check_errors("pwr_retired_off at boot");
  flush();
  check_counters();
  check_class_counts(32'h1fff);
  drain_fifo(popped);

  // without the boot test: a spare retired by its test in rotation is switched off
  pwr_expected_errors.delete();
  pcs_sram_fault_pkg::sram_clear_faults(PwrRetiredRowBank);
  pcs_boot_clear_faults();
  boot_test = 1'b0;
  pwr_boot();
  pwr_configure(pwr_ctrl(1'b0, 1'b1), PwrPaceUnits, PwrTimeoutReset, PwrSlot);
  pwr_wait_tests(2, 400_000);
  pwr_monitor_start(1'b0);
  pwr_fail_next_test(600, 11, victim);
  if (victim < 0) begin
    return;
  end
  expect_request(victim, 1'b1, 200, "spare retired in rotation", at);
  $display("pwr_retired_off: bank %0d retired in rotation, switched off at %0d", victim, at);
  if (bank_pwr_ret[victim] !== 1'b0) begin
    tb_error($sformatf("bank %0d switched off in retention mode", victim));
  end
  expect_untouched(victim, 3000, "spare retired in rotation");
  expect_power_state(victim, PowerOff, 1'b0, "pwr_retired_off in rotation");
  expect_rotation_goes_on(3, 60_000, "pwr_retired_off with one spare");
  pwr_finish("pwr_retired_off", 32'h13ff);
endtask
