module tb_bank_map #(
    parameter int unsigned NumChannels  = 16,
    parameter bit          RepairEnable = 1'b0
);
  import pcs_pkg::*;

  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam int DrainMax = 16;
  localparam int MinSpacing = 64;

  // the arming may rest on the role table of this many cycles back
  localparam int unsigned ArmHistory = 8;
  localparam int unsigned ArmWaitLimit = 40;
  localparam int unsigned EntryWindow = 4;
  localparam int unsigned StartWaitLimit = 4;
  localparam int unsigned JobWaitLimit = 3;
  localparam int unsigned RetireLatency = 2;
  localparam int unsigned NoSpareLatency = 4;
  localparam int unsigned OverrunLatency = NumChannels + 6;
  localparam int unsigned EndWaitLimit = 200;

  // rotation phase: slot and test times in the ratio of the budget (72,704 of 85,000 cycles)
  localparam int unsigned RotationSlot = 800;
  localparam int unsigned RotationSlots = 90;
  localparam int unsigned RotationBound = 40;
  localparam int unsigned StressCycles = 160_000;
  localparam int unsigned ExhaustCycles = 30_000;
  localparam longint unsigned CycleLimit = 400_000;
  localparam longint unsigned PowerCycleLimit = 400_000;
  localparam int unsigned ErrorLimit = 50;
  localparam int unsigned VerdictDelayMax = 12;
  localparam int unsigned TakeWaitLimit = 4;
  localparam int unsigned WakeWaitLimit = 3;
  localparam int unsigned ChoiceWaitLimit = 6;
  localparam longint PaceCycleMax = (longint'(1) << PaceCycleWidth) - 1;

  typedef enum int {
    PhaseInit,
    PhaseRotation,
    PhasePower,
    PhaseStress,
    PhaseFaults,
    PhaseExhaust,
    PhaseEnd
  } phase_e;

  typedef struct {
    int          channel;
    int          bank;
    hist_len_e   length;
    bin_map_t    map;
    int unsigned seq;
  } job_t;

  typedef struct {
    err_class_e cls;
    int         mem;
    int         addr;
    longint     deadline;
  } report_t;

  logic clk;
  logic rst_n;
  longint now;
  phase_e phase;
  int unsigned errors;
  string test_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // design under test
  pcs_slot_if slot_bus[NumChannels] ();
  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) role_bus ();
  pcs_assign_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) assign_bus ();
  pcs_job_if job_bus ();
  pcs_test_if test_bus[NumSpares] ();
  pcs_err_if err_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();

  logic init_done;
  logic [NumBanks-1:0] suspect;

  // allocator verdicts, driven by the testbench
  logic verdict;
  logic verdict_retest;
  bank_id_t verdict_bank;

  pcs_repair_if #(.NumEngines(NumSpares)) repair_bus ();

  assign repair_bus.verdict = verdict;
  assign repair_bus.retest = verdict_retest;
  assign repair_bus.bank = verdict_bank;

  pcs_bank_map #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .suspect_i  (suspect),
      .repair     (repair_bus),
      .slot       (slot_bus),
      .cfg        (cfg_bus),
      .role       (role_bus),
      .assignment (assign_bus),
      .job        (job_bus),
      .test       (test_bus),
      .power      (power_bus),
      .err        (err_bus)
  );

  // power controller stub and power gating configuration
  logic gate_spares;
  logic gate_retired;
  logic [PaceWidth-1:0] pace;
  logic [NumBanks-1:0] fault_set;
  int unsigned pwr_latency_min;
  int unsigned pwr_latency_max;
  logic [NumBanks-1:0] pwr_req;
  logic [NumBanks-1:0] pwr_ret;
  logic [NumBanks-1:0] pwr_ack;
  logic [NumBanks-1:0] pwr_fault;
  power_state_e [NumBanks-1:0] pwr_state;
  logic [NumBanks-1:0] pwr_on;
  logic [NumSpares-1:0] test_wake;

  tb_bank_map_power_stub #(
      .NumBanks(NumBanks)
  ) u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .want       (power_bus.want),
      .fault_set  (fault_set),
      .latency_min(pwr_latency_min),
      .latency_max(pwr_latency_max),
      .req        (pwr_req),
      .ret        (pwr_ret),
      .ack        (pwr_ack),
      .fault      (pwr_fault),
      .state      (pwr_state),
      .on         (pwr_on)
  );

  assign power_bus.state = pwr_state;
  assign power_bus.ret = pwr_ret;
  assign power_bus.on = pwr_on;
  assign power_bus.fault = pwr_fault;
  assign cfg_bus.gate_spares = gate_spares;
  assign cfg_bus.gate_retired = gate_retired;
  assign cfg_bus.pace = pace;
  assign cfg_bus.power_timeout = PowerTimeoutReset;

  // driven by the testbench
  logic [NumChannels-1:0] boundary;
  logic [NumChannels-1:0] drained;
  logic [NumChannels-1:0] next_enable;
  hist_len_e [NumChannels-1:0] next_length;
  bin_map_t [NumChannels-1:0] next_map;
  logic rotation_enable;
  logic job_ready;
  logic job_done;
  bank_id_t job_done_bank;
  logic [NumSpares-1:0] march_busy;
  logic [NumSpares-1:0] march_done;
  logic [NumSpares-1:0] march_pass;
  logic [NumSpares-1:0] test_start;
  bank_id_t [NumSpares-1:0] test_bank;

  // role assignment of the boot controller, random while load is low
  logic assign_load;
  bank_role_e [NumBanks-1:0] assign_role;
  channel_id_t [NumBanks-1:0] assign_owner;
  logic [NumChannels-1:0] assign_live;
  bank_id_t [NumChannels-1:0] assign_accum;
  bank_id_t [NumChannels-1:0] assign_readout;

  assign assign_bus.load = assign_load;
  assign assign_bus.role = assign_role;
  assign assign_bus.owner = assign_owner;
  assign assign_bus.live = assign_live;
  assign assign_bus.accum_bank = assign_accum;
  assign assign_bus.readout_bank = assign_readout;

  // seen from the design
  logic [NumChannels-1:0] ctx_in_slot;
  logic [NumChannels-1:0] ctx_enable;
  hist_len_e [NumChannels-1:0] ctx_length;
  bin_map_t [NumChannels-1:0] ctx_map;
  logic [NumChannels-1:0] ctx_bank_valid;
  bank_id_t [NumChannels-1:0] ctx_bank;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_slot
    assign slot_bus[channel].boundary = boundary[channel];
    assign slot_bus[channel].drained = drained[channel];
    assign ctx_in_slot[channel] = slot_bus[channel].in_slot;
    assign ctx_enable[channel] = slot_bus[channel].enable;
    assign ctx_length[channel] = slot_bus[channel].length;
    assign ctx_map[channel] = slot_bus[channel].bin_map;
    assign ctx_bank_valid[channel] = slot_bus[channel].bank_valid;
    assign ctx_bank[channel] = slot_bus[channel].bank;
  end

  assign cfg_bus.next_enable = next_enable;
  assign cfg_bus.next_length = next_length;
  assign cfg_bus.next_map = next_map;
  assign cfg_bus.rotation_enable = rotation_enable;
  assign cfg_bus.tte_enable = 1'b0;
  assign cfg_bus.scrub_enable = 1'b0;
  assign cfg_bus.march_program = '0;
  assign cfg_bus.march_last = '0;
  assign cfg_bus.march_backgrounds = '0;
  assign cfg_bus.tte_program = '0;
  assign cfg_bus.tte_last = '0;
  assign cfg_bus.scrub_interval = '0;
  assign job_bus.job_ready = job_ready;
  assign job_bus.done = job_done;
  assign job_bus.done_bank = job_done_bank;

  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_engine
    assign test_bus[engine].busy = march_busy[engine];
    assign test_bus[engine].done = march_done[engine];
    assign test_bus[engine].pass = march_pass[engine];
    assign test_bus[engine].fail_count = march_pass[engine] ? '0 : FailCountWidth'(1);
    assign test_bus[engine].fail_overflow = 1'b0;
    assign test_bus[engine].fail_word = '0;
    assign test_start[engine] = test_bus[engine].start;
    assign test_bank[engine] = test_bus[engine].bank;
    assign test_wake[engine] = test_bus[engine].wake;
  end

  // reference model of the role table, from the specification
  bank_role_e m_role[NumBanks];
  int m_owner[NumBanks];
  bit m_draining[NumBanks];
  bit m_queued[NumBanks];
  bit m_cleared[NumBanks];
  bit m_suspect[NumBanks];
  int unsigned m_test_seq[NumBanks];
  int unsigned m_tests_done;
  bit m_in_slot[NumChannels];
  bit m_enable[NumChannels];
  hist_len_e m_length[NumChannels];
  bin_map_t m_map[NumChannels];
  int unsigned m_seq[NumChannels];
  int m_accum[NumChannels];
  int m_readout[NumChannels][$];
  bit m_drain_wait[NumChannels];
  int m_drain_bank[NumChannels];
  longint unsigned m_overruns[NumChannels];
  job_t m_jobs[$];
  job_t m_taken[$];
  int m_test_queue[$];
  int m_engine_bank[NumSpares];
  bit m_engine_wait[NumSpares];
  int m_retest_pending[NumSpares];
  int m_fail_order[$];
  int m_alloc_engine;
  bit m_free_seen[NumSpares];
  bit m_retest_started[NumSpares];
  bit verdict_plan[NumBanks];
  int m_queue_seen;
  bit m_run_seen;
  bit m_retested[NumBanks];
  bit m_no_spare;
  bit m_init_seen;
  bit m_live[NumChannels];

  // model of power gating, from the specification
  bit m_queue_wake[$];
  bit m_engine_wake[NumSpares];
  bit m_expect_start[NumSpares];
  int m_expect_bank[NumSpares];
  bit m_expect_wake[NumSpares];
  bit m_power_suspect[NumBanks];
  bit m_waking[NumBanks];
  bit m_rose[NumBanks];
  longint m_role_since[NumBanks];
  longint unsigned m_wake_fails;
  int m_chosen;
  int m_best_history[$];
  bit m_choice_ok[NumBanks];
  int m_choice_wait;
  bit m_wake_due[NumBanks];
  bit m_wake_due_prev[NumBanks];
  int m_wake_wait[NumBanks];
  bit m_exchange_test_prev;
  bit m_fault_prev[NumBanks];
  int m_retire_open;
  int m_lowest;
  bit m_measuring;
  longint m_measure_from;
  bit m_slot_measured;
  longint m_slot_cycles;
  longint m_pace;
  longint m_pace_stage;
  longint unsigned m_wake_fails_prev;
  longint m_pace_prev;
  longint m_arm_at;
  bit m_expired_prev;
  bit m_urgent_prev[NumBanks];
  power_want_e m_want_prev[NumBanks];
  bit m_retain_must[NumBanks];
  bit m_retain_may[NumBanks];
  bit m_retain_stable[NumBanks];
  bit m_want_on[NumBanks];
  bit m_want_off[NumBanks];
  bit m_want_known;
  bit force_retest;
  bit m_choice_armed_prev;

  // the assignment of this run, from the boot rules: the passing banks in bank order give each
  // channel its accumulate and readout bank until fewer than two are left, the rest are spares
  logic [NumBanks-1:0] plan_retired;
  bit plan_boot_test;
  bit plan_spare_testing;
  bank_role_e plan_role[NumBanks];
  int plan_owner[NumBanks];
  bit plan_live[NumChannels];
  int plan_accum[NumChannels];
  int plan_readout[NumChannels];
  int plan_spares;
  int plan_live_count;
  bit plan_is_reset;
  longint first_exchange_at;
  longint first_pass_at;
  report_t m_reports[$];
  int m_oldest_history[$];
  bit m_expect_armed;
  int m_expect_armed_bank;
  bit m_arm_allowed;
  bit m_arm_eligible[NumBanks];
  longint m_entered[NumBanks];
  bit m_armed_accum;
  longint m_pair_pass_at;
  longint m_pair_exchange_at;
  int m_pair_entered;

  // liveness and measurements
  int unsigned arm_wait;
  int unsigned arm_wait_max;
  int unsigned start_wait;
  int unsigned job_wait;
  longint last_pass[NumBanks];
  longint rotation_start;
  longint rotation_end;
  longint rotation_interval_max;
  int rotation_interval_bank;
  int unsigned tests_passed[NumBanks];

  // coverage
  int unsigned cov_overrun;
  int unsigned cov_drained_at_boundary;
  int unsigned cov_aligned;
  int unsigned cov_multi_seal;
  int unsigned cov_exchange;
  int unsigned cov_exchange_disabled;
  int unsigned cov_exchange_second;
  int unsigned cov_done_at_boundary;
  int unsigned cov_done_before_boundary;
  int unsigned cov_armed_boundary;
  int unsigned cov_accum_exchanged;
  int unsigned cov_pair_exchange;
  int unsigned cov_pair_rearm;
  int unsigned cov_retire;
  int unsigned cov_retest;
  int unsigned cov_retest_pass;
  int unsigned cov_retest_fail;
  int unsigned cov_no_spare;
  int unsigned cov_both_testing;
  int unsigned cov_same_pass;
  int unsigned cov_same_end;
  int unsigned cov_two_failed;
  int unsigned cov_engine_tests[NumSpares];
  int unsigned cov_engine_retests[NumSpares];
  int unsigned take_wait;
  int unsigned cov_length_change;
  int unsigned cov_map_change;
  int unsigned cov_enable_commit;
  int unsigned cov_disable_commit;
  int unsigned cov_disabled_stalled;
  int unsigned cov_suspect_arm;
  int unsigned cov_jobs;
  int unsigned cov_dead_boundary;
  int unsigned cov_dead_event_slot;
  int unsigned cov_paced_arm;
  int unsigned cov_urgent_arm;
  int unsigned cov_retained;
  int unsigned cov_woken;
  int unsigned cov_wake_pass;
  int unsigned cov_wake_fail;
  int unsigned cov_wake_chosen;
  int unsigned cov_gate_toggle_busy;
  int unsigned cov_pg1;
  int unsigned cov_pg4;
  int unsigned cov_both_retained;
  int unsigned cov_chosen_retained;
  int unsigned cov_slot_measures;
  int unsigned cov_pace_slot;
  int unsigned cov_pace_register;
  int unsigned cov_retired_off;
  int unsigned cov_fault_role[6];
  int unsigned cov_multi_retire;
  int unsigned cov_fault_at_end;
  longint arm_gap_min;
  longint ready_wait_max;
  longint m_ready_at[NumBanks];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL %s: %0d errors, first at the top of the log", test_name, errors);
      $fatal(1, "tb_bank_map failed");
    end
  endfunction

  function automatic bit m_idle(int bank);
    return !m_draining[bank] && m_cleared[bank] && !m_queued[bank];
  endfunction

  function automatic bit m_in_service(int bank);
    return m_role[bank] == RoleAccum || m_role[bank] == RoleReadout;
  endfunction

  // the readout bank of an enabled channel, and both banks of a disabled one
  function automatic bit m_exchangeable(int bank);
    if (m_role[bank] == RoleReadout) begin
      return 1'b1;
    end
    if (m_role[bank] == RoleAccum) begin
      return !m_enable[m_owner[bank]];
    end
    return 1'b0;
  endfunction

  // suspect banks first, then the oldest test, then the lowest bank number
  function automatic int m_oldest();
    int best;
    best = -1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (m_in_service(bank)) begin
        if (best < 0) begin
          best = bank;
        end else if (m_urgent(bank) != m_urgent(best)) begin
          if (m_urgent(bank)) best = bank;
        end else if (m_test_seq[bank] < m_test_seq[best]) begin
          best = bank;
        end
      end
    end
    return best;
  endfunction

  function automatic int m_first_ready();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (m_role[bank] == RoleReady && !pwr_fault[bank]) return bank;
    end
    return -1;
  endfunction

  function automatic bit m_urgent(int bank);
    return m_suspect[bank] || m_power_suspect[bank];
  endfunction

  function automatic int m_age(int bank);
    return (m_tests_done - m_test_seq[bank]) & 32'hffff;
  endfunction

  // the ready spare without a power error whose test passed first
  function automatic int m_best_spare();
    int best;
    best = -1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (m_role[bank] == RoleReady && !pwr_fault[bank]) begin
        if (best < 0 || m_age(bank) > m_age(best)) best = bank;
      end
    end
    return best;
  endfunction

  function automatic int m_open_retires();
    int count;
    count = 0;
    foreach (m_reports[index]) begin
      if (m_reports[index].cls == ErrRetire) count++;
    end
    return count;
  endfunction

  // a retirement: the bank leaves every queue and is reported within a few cycles, one a cycle
  function automatic void m_retire(int bank, ref bank_role_e next_role[NumBanks],
                                   ref bit next_cleared[NumBanks]);
    next_role[bank] = RoleRetired;
    next_cleared[bank] = 0;
    m_waking[bank] = 0;
    if (m_chosen == bank) m_chosen = -1;
    expect_report(ErrRetire, bank, 0, now + 2 + 2 * m_open_retires());
    cov_retire++;
  endfunction

  function automatic bit m_any_spare();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (m_role[bank] == RoleReady || m_role[bank] == RoleTesting) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void expect_report(err_class_e cls, int mem, int addr, longint deadline);
    report_t report;
    report.cls = cls;
    report.mem = mem;
    report.addr = addr;
    report.deadline = deadline;
    m_reports.push_back(report);
  endfunction

  function automatic void m_reset();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank < 2 * NumChannels) begin
        m_role[bank]  = (bank % 2 == 0) ? RoleAccum : RoleReadout;
        m_owner[bank] = bank / 2;
      end else begin
        m_role[bank]  = RoleTesting;
        m_owner[bank] = 0;
      end
      m_draining[bank] = 0;
      m_queued[bank] = 0;
      m_cleared[bank] = 0;
      m_suspect[bank] = 0;
      m_test_seq[bank] = 0;
      m_entered[bank] = -1000;
      last_pass[bank] = -1;
      tests_passed[bank] = 0;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      m_in_slot[channel] = 0;
      m_enable[channel] = 0;
      m_length[channel] = Len1024;
      m_map[channel] = BinMapReset;
      m_seq[channel] = 0;
      m_accum[channel] = 2 * channel;
      m_readout[channel].delete();
      m_readout[channel].push_back(2 * channel + 1);
      m_drain_wait[channel] = 0;
      m_drain_bank[channel] = -1;
      m_overruns[channel] = 0;
      m_live[channel] = 1;
    end
    m_tests_done = 0;
    m_jobs.delete();
    m_taken.delete();
    m_test_queue.delete();
    m_queue_wake.delete();
    for (int bank = 2 * NumChannels; bank < NumBanks; bank++) begin
      m_test_queue.push_back(bank);
      m_queue_wake.push_back(0);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      m_power_suspect[bank] = 0;
      m_waking[bank] = 0;
      m_rose[bank] = 0;
      m_role_since[bank] = -1000;
      m_choice_ok[bank] = 0;
      m_wake_due[bank] = 0;
      m_wake_due_prev[bank] = 0;
      m_wake_wait[bank] = 0;
      m_fault_prev[bank] = 0;
      m_urgent_prev[bank] = 0;
      m_want_prev[bank] = WantOn;
      m_retain_must[bank] = 0;
      m_retain_may[bank] = 0;
      m_retain_stable[bank] = 0;
      m_want_on[bank] = 1;
      m_want_off[bank] = 0;
      m_ready_at[bank] = -1;
    end
    m_wake_fails = 0;
    m_chosen = -1;
    m_best_history.delete();
    m_choice_wait = 0;
    m_exchange_test_prev = 0;
    m_retire_open = 0;
    m_lowest = -1;
    m_measuring = 0;
    m_measure_from = 0;
    m_slot_measured = 0;
    m_slot_cycles = 0;
    m_pace = 0;
    m_pace_stage = 0;
    m_wake_fails_prev = 0;
    m_pace_prev = 0;
    m_arm_at = 0;
    m_expired_prev = 1;
    m_want_known = 1;
    for (int engine = 0; engine < NumSpares; engine++) begin
      m_engine_bank[engine] = -1;
      m_engine_wake[engine] = 0;
      m_expect_start[engine] = 0;
      m_expect_bank[engine] = -1;
      m_expect_wake[engine] = 0;
      m_engine_wait[engine] = 0;
      m_retest_pending[engine] = -1;
      m_free_seen[engine] = 0;
      m_retest_started[engine] = 0;
    end
    m_fail_order.delete();
    m_alloc_engine = -1;
    m_queue_seen = 0;
    m_run_seen = 0;
    for (int bank = 0; bank < NumBanks; bank++) m_retested[bank] = 0;
    m_no_spare  = 0;
    m_init_seen = 0;
    m_reports.delete();
    m_oldest_history.delete();
    m_expect_armed = 0;
    m_expect_armed_bank = -1;
    m_arm_allowed = 0;
    for (int bank = 0; bank < NumBanks; bank++) m_arm_eligible[bank] = 0;
    m_armed_accum = 0;
    m_pair_pass_at = -1000;
    m_pair_exchange_at = -1000;
    m_pair_entered = -1;
  endfunction

  // the assignment that the boot controller would load for the retired banks of the plan
  function automatic void plan_assignment();
    int passing;
    int pairs;
    int index;
    passing = 0;
    for (int bank = 0; bank < NumBanks; bank++) passing += plan_retired[bank] ? 0 : 1;
    pairs = passing / 2;
    if (pairs > NumChannels) pairs = NumChannels;
    plan_live_count = pairs;
    plan_spares = 0;
    index = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      plan_live[channel] = channel < pairs;
      plan_accum[channel] = 0;
      plan_readout[channel] = 0;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      plan_owner[bank] = 0;
      if (plan_retired[bank]) begin
        plan_role[bank] = RoleRetired;
      end else begin
        if (index < 2 * pairs) begin
          plan_owner[bank] = index / 2;
          if (index % 2 == 0) begin
            plan_role[bank] = RoleAccum;
            plan_accum[index/2] = bank;
          end else begin
            plan_role[bank] = RoleReadout;
            plan_readout[index/2] = bank;
          end
        end else begin
          plan_role[bank] = plan_spare_testing ? RoleTesting : RoleReady;
          plan_spares++;
        end
        index++;
      end
    end
    plan_is_reset = 1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank < 2 * NumChannels) begin
        if (plan_role[bank] != ((bank % 2 == 0) ? RoleAccum : RoleReadout)
            || plan_owner[bank] != bank / 2) begin
          plan_is_reset = 0;
        end
      end else if (plan_role[bank] != RoleTesting) begin
        plan_is_reset = 0;
      end
    end
  endfunction

  // the load in the model: the table of the assignment, the testing banks queued in bank order,
  // and only the ready banks cleared until init_done
  function automatic void m_load();
    bit was_in_service[NumBanks];
    int spares;
    for (int bank = 0; bank < NumBanks; bank++) was_in_service[bank] = m_in_service(bank);
    m_test_queue.delete();
    m_queue_wake.delete();
    spares = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      m_role[bank] = plan_role[bank];
      m_owner[bank] = plan_owner[bank];
      m_draining[bank] = 0;
      m_queued[bank] = 0;
      m_cleared[bank] = plan_role[bank] == RoleReady;
      m_suspect[bank] = 0;
      m_test_seq[bank] = 0;
      if (plan_role[bank] == RoleTesting) begin
        m_test_queue.push_back(bank);
        m_queue_wake.push_back(0);
      end
      m_power_suspect[bank] = 0;
      m_waking[bank] = 0;
      m_rose[bank] = 0;
      m_role_since[bank] = -1000;
      if (plan_role[bank] == RoleTesting || plan_role[bank] == RoleReady) spares++;
      if (m_in_service(bank) && !was_in_service[bank]) m_entered[bank] = now;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      m_live[channel] = plan_live[channel];
      m_readout[channel].delete();
      if (plan_live[channel]) begin
        m_accum[channel] = plan_accum[channel];
        m_readout[channel].push_back(plan_readout[channel]);
      end else begin
        m_accum[channel] = -1;
      end
    end
    // the boot controller reports a missing spare, the bank map only shows it
    m_no_spare = (spares == 0);
  endfunction

  // registered view against the model
  function automatic void compare_view();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (role_bus.role[bank] != m_role[bank]) begin
        fail($sformatf(
             "bank %0d role %s, expected %s", bank, role_bus.role[bank].name(), m_role[bank].name()
             ));
      end
      if ((m_role[bank] == RoleAccum || m_role[bank] == RoleReadout)
          && int'(role_bus.owner[bank]) != m_owner[bank]) begin
        fail($sformatf("bank %0d owner %0d, expected %0d", bank, role_bus.owner[bank], m_owner[bank]
             ));
      end
      if (role_bus.draining[bank] != m_draining[bank]) begin
        fail($sformatf(
             "bank %0d draining %0b, expected %0b", bank, role_bus.draining[bank], m_draining[bank]
             ));
      end
      if (role_bus.queued[bank] != m_queued[bank]) begin
        fail($sformatf(
             "bank %0d queued %0b, expected %0b", bank, role_bus.queued[bank], m_queued[bank]));
      end
      if (role_bus.cleared[bank] != m_cleared[bank]) begin
        fail($sformatf(
             "bank %0d cleared %0b, expected %0b", bank, role_bus.cleared[bank], m_cleared[bank]));
      end
      if (role_bus.suspect[bank] != m_suspect[bank]) begin
        fail($sformatf(
             "bank %0d suspect %0b, expected %0b", bank, role_bus.suspect[bank], m_suspect[bank]));
      end
      begin
        int holder;
        holder = -1;
        for (int engine = 0; engine < NumSpares; engine++) begin
          // the start pulse and the bank being held show in the same cycle
          if (m_engine_bank[engine] == bank || (test_start[engine] && int'(test_bank[engine]) == bank))
          begin
            holder = engine;
          end
        end
        if (role_bus.under_test[bank] != (holder >= 0)
            || (holder >= 0 && int'(role_bus.test_engine[bank]) != holder)) begin
          fail($sformatf(
               "bank %0d under test %0b on engine %0d, expected engine %0d",
               bank,
               role_bus.under_test[bank],
               role_bus.test_engine[bank],
               holder
               ));
        end
      end
      if (role_bus.test_seq[bank] != TestSeqWidth'(m_test_seq[bank])) begin
        fail($sformatf(
             "bank %0d test_seq %0d, expected %0d", bank, role_bus.test_seq[bank], m_test_seq[bank]
             ));
      end
    end
    if (role_bus.tests_done != TestSeqWidth'(m_tests_done)) begin
      fail($sformatf("tests_done %0d, expected %0d", role_bus.tests_done, m_tests_done));
    end
    if (role_bus.no_spare != m_no_spare) begin
      fail($sformatf("no_spare %0b, expected %0b", role_bus.no_spare, m_no_spare));
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (role_bus.in_slot[channel] != m_in_slot[channel]
          || role_bus.enable[channel] != m_enable[channel]
          || role_bus.length[channel] != m_length[channel]
          || role_bus.bin_map[channel] != m_map[channel]
          || role_bus.slot_seq[channel] != SlotSeqWidth'(m_seq[channel])) begin
        fail($sformatf(
             "channel %0d slot state %0b %0b %s %05x %0d, expected %0b %0b %s %05x %0d",
             channel,
             role_bus.in_slot[channel],
             role_bus.enable[channel],
             role_bus.length[channel].name(),
             role_bus.bin_map[channel],
             role_bus.slot_seq[channel],
             m_in_slot[channel],
             m_enable[channel],
             m_length[channel].name(),
             m_map[channel],
             m_seq[channel]
             ));
      end
      if (role_bus.accum_valid[channel] != (m_accum[channel] >= 0)
          || (m_accum[channel] >= 0 && int'(role_bus.accum_bank[channel]) != m_accum[channel])) begin
        fail($sformatf(
             "channel %0d accumulate bank %0b/%0d, expected %0d",
             channel,
             role_bus.accum_valid[channel],
             role_bus.accum_bank[channel],
             m_accum[channel]
             ));
      end
      if (longint'(role_bus.overruns[channel]) != m_overruns[channel]) begin
        fail($sformatf(
             "channel %0d overruns %0d, expected %0d",
             channel,
             role_bus.overruns[channel],
             m_overruns[channel]
             ));
      end
    end
  endfunction

  // roles exclusive: each channel owns two banks, the rest are spares
  function automatic void check_roles();
    int owned  [NumChannels];
    int spares;
    spares = 0;
    for (int channel = 0; channel < NumChannels; channel++) owned[channel] = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (m_role[bank] == RoleAccum || m_role[bank] == RoleReadout) begin
        owned[m_owner[bank]]++;
      end else begin
        spares++;
      end
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      int listed;
      int expected;
      listed   = m_readout[channel].size() + ((m_accum[channel] >= 0) ? 1 : 0);
      expected = m_live[channel] ? 2 : 0;
      if (owned[channel] != expected || listed != expected) begin
        fail($sformatf("channel %0d owns %0d banks and lists %0d", channel, owned[channel], listed
             ));
      end
    end
    begin
      int live_count;
      live_count = 0;
      for (int channel = 0; channel < NumChannels; channel++) live_count += m_live[channel];
      if (spares != NumBanks - 2 * live_count) begin
        fail($sformatf("%0d spare banks with %0d channels in service", spares, live_count));
      end
    end
  endfunction

  // error reports; every retirement frees the bank's entries at the allocator as it is reported
  function automatic void check_reports();
    bit retire_report;
    retire_report = err_bus.valid && err_bus.err_class == ErrRetire;
    if (repair_bus.free !== retire_report
        || (retire_report && int'(repair_bus.free_bank) != int'(err_bus.mem))) begin
      fail($sformatf(
           "allocator free %0b of bank %0d with retire report %0b of bank %0d",
           repair_bus.free,
           repair_bus.free_bank,
           retire_report,
           err_bus.mem
           ));
    end
    if (err_bus.valid) begin
      int found;
      found = -1;
      foreach (m_reports[index]) begin
        if (found < 0 && m_reports[index].cls == err_bus.err_class
            && m_reports[index].mem == int'(err_bus.mem)
            && m_reports[index].addr == int'(err_bus.addr)) begin
          found = index;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected report %s mem %0d addr %0d",
             err_bus.err_class.name(),
             err_bus.mem,
             err_bus.addr
             ));
      end else begin
        m_reports.delete(found);
      end
    end
    foreach (m_reports[index]) begin
      if (m_reports[index].deadline < now) begin
        fail($sformatf(
             "report %s mem %0d addr %0d missing",
             m_reports[index].cls.name(),
             m_reports[index].mem,
             m_reports[index].addr
             ));
        m_reports[index].deadline = 64'h7fff_ffff_ffff_ffff;
      end
    end
  endfunction

  // slot length on the lowest channel whose current slot is enabled, by the channel state of this
  // cycle, and the pace that comes into force a cycle after the next
  function automatic longint pace_step();
    int lowest;
    bit start;
    longint next;
    longint register_cycles;
    lowest = -1;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (m_enable[channel]) lowest = channel;
    end
    start = lowest >= 0 && boundary[lowest];
    register_cycles = longint'(pace) * 1024;
    if (pace == 0) begin
      next = 0;
    end else if (m_slot_measured && m_slot_cycles < register_cycles) begin
      next = m_slot_cycles;
      cov_pace_slot++;
    end else begin
      next = register_cycles;
      if (m_slot_measured) cov_pace_register++;
    end
    if (lowest != m_lowest) begin
      m_measuring = start;
      m_measure_from = now;
    end else if (start) begin
      if (m_measuring) begin
        m_slot_measured = 1;
        m_slot_cycles   = now - m_measure_from;
        if (m_slot_cycles > PaceCycleMax) m_slot_cycles = PaceCycleMax;
        cov_slot_measures++;
      end
      m_measuring = 1;
      m_measure_from = now;
    end
    m_lowest = lowest;
    return next;
  endfunction

  // what the power unit must decide in this cycle, from the state of the cycle: the wake checks
  // that are due, the spares that may be chosen, and what each bank's power request may be next
  function automatic void power_expect(int chosen_now, bit expired_now);
    bit running;
    bit choice_waits;
    running = m_pace != 0 && !expired_now;
    choice_waits = role_bus.armed_valid && chosen_now < 0;
    m_want_known = !assign_load;
    for (int bank = 0; bank < NumBanks; bank++) begin
      bit settled;
      bit may;
      settled = now - m_role_since[bank] >= PowerSettle;
      m_wake_due_prev[bank] = m_wake_due[bank];
      m_wake_due[bank] = m_role[bank] == RoleReady && m_rose[bank] && pwr_on[bank]
          && !pwr_fault[bank] && power_bus.want[bank] == WantOn;
      if (m_wake_due[bank] && m_wake_due_prev[bank]) begin
        m_wake_wait[bank]++;
        if (m_wake_wait[bank] > WakeWaitLimit) begin
          fail($sformatf("spare %0d on again after a gating, but no wake check", bank));
          m_wake_wait[bank] = 0;
        end
      end else begin
        m_wake_wait[bank] = 0;
      end
      m_choice_ok[bank] = m_role[bank] == RoleReady && !pwr_fault[bank] && rotation_enable
          && chosen_now < 0;
      may = gate_spares && m_init_seen && running && !choice_waits && m_role[bank] == RoleReady
          && settled && !m_rose[bank] && !pwr_fault[bank] && chosen_now != bank
          && power_bus.want[bank] == WantOn;
      m_retain_stable[bank] = may && m_retain_may[bank];
      m_retain_may[bank] = may;
      m_retain_must[bank] = power_bus.want[bank] == WantRetain && gate_spares
          && m_role[bank] == RoleReady && !pwr_fault[bank] && chosen_now != bank;
      m_want_off[bank] = gate_retired && m_role[bank] == RoleRetired && settled && !pwr_fault[bank];
      m_want_on[bank] = !m_want_off[bank] && !m_retain_must[bank] && !may;
      m_want_prev[bank] = power_bus.want[bank];

      // the request rose since the last test: a wake check is due once the bank is on
      if (m_role[bank] != RoleReady) begin
        m_rose[bank] = 0;
      end else if (pwr_req[bank] && !m_rose[bank]) begin
        m_rose[bank] = 1;
        cov_retained++;
        if (bank == chosen_now) cov_chosen_retained++;
      end
    end
    if (assign_load) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        m_want_off[bank] = gate_retired && plan_role[bank] == RoleRetired && !pwr_fault[bank];
        m_want_on[bank] = !m_want_off[bank];
        m_retain_must[bank] = 0;
        m_retain_may[bank] = 0;
        m_retain_stable[bank] = 0;
      end
    end
  endfunction

  // what the power unit did in the last cycle, seen in its registered outputs: a new choice of
  // spare and new wake checks, both checked against the rules and then taken into the model
  function automatic void observe_power();
    if (role_bus.chosen_valid && m_chosen < 0) begin
      int bank;
      bit listed;
      bank   = int'(role_bus.chosen_bank);
      listed = 0;
      foreach (m_best_history[index]) begin
        if (m_best_history[index] == bank) listed = 1;
      end
      if (bank >= NumBanks || !m_choice_ok[bank] || !role_bus.armed_valid) begin
        fail($sformatf("spare %0d chosen while it could not be", bank));
      end else if (!listed) begin
        fail($sformatf(
             "spare %0d chosen, not the first-finished ready spare of the last %0d cycles",
             bank,
             ArmHistory
             ));
      end else begin
        m_chosen = bank;
        if (pwr_req[bank] || pwr_ack[bank]) cov_chosen_retained++;
      end
    end else if (role_bus.chosen_valid && int'(role_bus.chosen_bank) != m_chosen) begin
      fail($sformatf("chosen spare changed from %0d to %0d", m_chosen, role_bus.chosen_bank));
    end else if (!role_bus.chosen_valid && m_chosen >= 0) begin
      fail($sformatf("choice of spare %0d dropped", m_chosen));
      m_chosen = -1;
    end

    // a spare is chosen within four cycles of the arming while a ready spare is there
    if (role_bus.armed_valid && m_chosen < 0 && m_best_spare() >= 0) begin
      m_choice_wait++;
      if (m_choice_wait > ChoiceWaitLimit) begin
        fail("armed bank without a chosen spare while a spare is ready");
        m_choice_wait = 0;
      end
    end else begin
      m_choice_wait = 0;
    end

    // wake checks: a ready spare goes to testing once it is on again after its request rose
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (role_bus.waking[bank] && !m_waking[bank]) begin
        if (m_role[bank] != RoleReady || !m_wake_due[bank] || !m_wake_due_prev[bank]
            || m_exchange_test_prev) begin
          fail($sformatf("spare %0d sent to its wake check while it was not due", bank));
        end
        m_role[bank] = RoleTesting;
        m_role_since[bank] = now;
        m_waking[bank] = 1;
        m_rose[bank] = 0;
        m_wake_due[bank] = 0;
        m_test_queue.push_back(bank);
        m_queue_wake.push_back(1);
        cov_woken++;
      end
    end
  endfunction

  // the power view against the model
  function automatic void check_power();
    bit armed_rose;
    armed_rose = role_bus.armed_valid && !m_choice_armed_prev;
    for (int bank = 0; bank < NumBanks; bank++) begin
      power_want_e want;
      want = power_bus.want[bank];
      if (role_bus.power_suspect[bank] != m_power_suspect[bank]) begin
        fail($sformatf(
             "bank %0d power suspect %0b, expected %0b",
             bank,
             role_bus.power_suspect[bank],
             m_power_suspect[bank]
             ));
      end
      if (role_bus.waking[bank] != m_waking[bank]) begin
        fail($sformatf(
             "bank %0d waking %0b, expected %0b", bank, role_bus.waking[bank], m_waking[bank]));
      end
      if (!m_want_known) begin
        // the wants of the load cycle follow from the assignment
      end else if (m_want_off[bank]) begin
        if (want != WantOff) fail($sformatf("bank %0d asks %s, expected off", bank, want.name()));
      end else if (m_want_on[bank] || (role_bus.chosen_valid && int'(role_bus.chosen_bank) == bank))
      begin
        if (want != WantOn) fail($sformatf("bank %0d asks %s, expected on", bank, want.name()));
      end else if (m_retain_must[bank]) begin
        if (want != WantRetain) begin
          fail($sformatf("retained spare %0d asks %s", bank, want.name()));
        end
      end else if (armed_rose || !m_retain_may[bank]) begin
        if (want != WantOn) begin
          fail($sformatf("spare %0d asks %s, expected on", bank, want.name()));
        end
      end else if (m_retain_stable[bank] && want != WantRetain) begin
        fail($sformatf("spare %0d not gated while the pace runs", bank));
      end else if (want == WantOff) begin
        fail($sformatf("spare %0d asks off", bank));
      end
      if (want == WantOff && m_role[bank] == RoleRetired) cov_retired_off++;
    end
    // the count may show a failure a cycle after it
    if (role_bus.wake_fails != 32'(m_wake_fails) && role_bus.wake_fails != 32'(m_wake_fails_prev))
    begin
      fail($sformatf("wake_fails %0d, expected %0d", role_bus.wake_fails, m_wake_fails));
    end
    m_wake_fails_prev = m_wake_fails;
    if (role_bus.slot_measured != m_slot_measured
        || longint'(role_bus.slot_cycles) != (m_slot_measured ? m_slot_cycles : 0)) begin
      fail($sformatf(
           "slot measure %0b/%0d, expected %0b/%0d",
           role_bus.slot_measured,
           role_bus.slot_cycles,
           m_slot_measured,
           m_slot_cycles
           ));
    end
    if (longint'(role_bus.pace_cycles) != m_pace) begin
      fail($sformatf("pace in force %0d, expected %0d", role_bus.pace_cycles, m_pace));
    end
    m_choice_armed_prev = role_bus.armed_valid;
  endfunction

  // one cycle of the model: decisions on the table as it stood in this cycle
  function automatic void model_step();
    bank_role_e next_role[NumBanks];
    int next_owner[NumBanks];
    bit next_draining[NumBanks];
    bit next_queued[NumBanks];
    bit next_cleared[NumBanks];
    bit next_suspect[NumBanks];
    int new_accum[NumChannels];
    bit exchangeable_now[NumBanks];
    bit any_ready;
    int seals;
    int boundaries;
    int oldest;
    bit exchanged_now;
    bit free_now[NumSpares];
    bit expired_now;
    int chosen_now;
    bit urgent_now[NumBanks];
    longint pace_next;
    bit urgent_any;
    bit spare_on;
    int retired_now;

    next_role = m_role;
    next_owner = m_owner;
    next_draining = m_draining;
    next_queued = m_queued;
    next_cleared = m_cleared;
    next_suspect = m_suspect;
    any_ready = (m_first_ready() >= 0);
    seals = 0;
    chosen_now = m_chosen;
    for (int bank = 0; bank < NumBanks; bank++) urgent_now[bank] = m_urgent(bank);
    pace_next = pace_step();
    m_best_history.push_back(m_best_spare());
    if (m_best_history.size() > ArmHistory + 1) void'(m_best_history.pop_front());
    boundaries = 0;
    exchanged_now = 0;

    oldest = m_oldest();
    m_oldest_history.push_back(oldest);
    if (m_oldest_history.size() > ArmHistory + 1) void'(m_oldest_history.pop_front());

    // the cases of the second review, on the table of this cycle
    if (role_bus.armed_valid) begin
      int armed;
      int owner;
      armed = int'(role_bus.armed_bank);
      owner = m_owner[armed];
      if (boundary[owner] && any_ready && m_role[armed] == RoleReadout && m_enable[owner]) begin
        if (job_done && int'(job_done_bank) == armed) cov_done_at_boundary++;
      end
    end

    // arming seen in this cycle against the rules
    if (role_bus.armed_valid) begin
      if (!m_expect_armed) begin
        bit listed;
        listed = 0;
        foreach (m_oldest_history[index]) begin
          if (m_oldest_history[index] == int'(role_bus.armed_bank)) listed = 1;
        end
        if (!m_arm_allowed || !m_arm_eligible[role_bus.armed_bank]) begin
          fail($sformatf("bank %0d armed while arming was not allowed", role_bus.armed_bank));
        end else if (!m_expired_prev && !m_urgent_prev[role_bus.armed_bank]) begin
          fail($sformatf(
               "bank %0d armed %0d cycles after the last arming, pace %0d",
               role_bus.armed_bank,
               now - 1 - m_arm_at,
               m_pace_prev
               ));
        end else if (!listed) begin
          fail($sformatf(
               "bank %0d armed, not the oldest bank in service of the last %0d cycles",
               role_bus.armed_bank,
               ArmHistory
               ));
        end
        if (m_suspect[role_bus.armed_bank]) cov_suspect_arm++;
        if (m_urgent_prev[role_bus.armed_bank] && !m_expired_prev) cov_urgent_arm++;
        if (m_pace_prev != 0 && m_expired_prev && !m_urgent_prev[role_bus.armed_bank]) begin
          cov_paced_arm++;
          if (now - 1 - m_arm_at < arm_gap_min) arm_gap_min = now - 1 - m_arm_at;
        end
        m_arm_at = now - 1;
        m_armed_accum = m_role[role_bus.armed_bank] == RoleAccum
            && m_enable[m_owner[role_bus.armed_bank]];

        // the first arming after an exchange that followed two passes in one cycle
        if (now - m_pair_exchange_at <= longint'(ArmHistory) + EntryWindow) begin
          cov_pair_rearm++;
          if (int'(role_bus.armed_bank) == m_pair_entered) begin
            fail($sformatf("bank %0d armed right after it entered service", m_pair_entered));
          end
          m_pair_exchange_at = -1000;
        end
      end else if (int'(role_bus.armed_bank) != m_expect_armed_bank) begin
        fail($sformatf(
             "armed bank changed from %0d to %0d", m_expect_armed_bank, role_bus.armed_bank));
      end
    end else if (m_expect_armed) begin
      fail($sformatf("arming of bank %0d dropped", m_expect_armed_bank));
    end

    // the pace in force and the cycles since the last arming
    expired_now = (m_init_seen ? now - m_arm_at : 0) >= m_pace;
    urgent_any  = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (m_in_service(bank) && m_urgent(bank)) urgent_any = 1;
    end
    retired_now = 0;

    // arming liveness
    if (!role_bus.armed_valid && rotation_enable && any_ready && oldest >= 0
        && (expired_now || urgent_any)) begin
      arm_wait++;
      if (arm_wait > arm_wait_max) arm_wait_max = arm_wait;
      if (arm_wait > ArmWaitLimit) begin
        fail("no bank armed while a bank is ready");
        arm_wait = 0;
      end
    end else begin
      arm_wait = 0;
    end

    // a bank that entered service in the last four cycles is not armed
    for (int bank = 0; bank < NumBanks; bank++) begin
      exchangeable_now[bank] = m_exchangeable(bank);
      m_arm_eligible[bank]   = m_in_service(bank) && (now - m_entered[bank] > EntryWindow);
    end

    // drained handshakes
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (drained[channel] && m_drain_wait[channel]) begin
        if (m_drain_bank[channel] >= 0) next_draining[m_drain_bank[channel]] = 0;
      end else if (drained[channel] && !boundary[channel]) begin
        fail($sformatf("testbench drained channel %0d without a boundary", channel));
      end
    end

    // boundaries, lowest channel first
    for (int channel = 0; channel < NumChannels; channel++) begin
      new_accum[channel] = m_accum[channel];
      if (boundary[channel]) begin
        int sealed;
        bit drained_now;
        boundaries++;
        sealed = -1;
        drained_now = drained[channel] && !m_drain_wait[channel];
        if (drained_now) cov_drained_at_boundary++;
        if (m_enable[channel] && m_accum[channel] >= 0) begin
          job_t job;
          sealed = m_accum[channel];
          next_role[sealed] = RoleReadout;
          next_draining[sealed] = !drained_now;
          next_cleared[sealed] = 0;
          next_queued[sealed] = 1;
          job.channel = channel;
          job.bank = sealed;
          job.length = m_length[channel];
          job.map = m_map[channel];
          job.seq = m_seq[channel];
          m_jobs.push_back(job);
          m_readout[channel].push_back(sealed);
          new_accum[channel] = -1;
          seals++;
        end
        if (!m_live[channel]) begin
          if (next_enable[channel]) cov_dead_boundary++;
        end else if (new_accum[channel] < 0) begin
          int late;
          late = m_readout[channel][0];
          if (m_idle(late)) begin
            if (role_bus.armed_valid && int'(role_bus.armed_bank) == late && any_ready) begin
              cov_done_before_boundary++;
            end
            next_role[late] = RoleAccum;
            new_accum[channel] = late;
            void'(m_readout[channel].pop_front());
          end else if (next_enable[channel]) begin
            m_overruns[channel]++;
            cov_overrun++;
            expect_report(ErrOverrun, late, channel, now + OverrunLatency);
          end
        end
        m_drain_wait[channel] = !drained_now;
        m_drain_bank[channel] = (sealed >= 0 && !drained_now) ? sealed : -1;
        if (next_length[channel] != m_length[channel] && m_in_slot[channel]) cov_length_change++;
        if (next_map[channel] != m_map[channel] && m_in_slot[channel]) cov_map_change++;
        if (next_enable[channel] && !m_enable[channel] && m_in_slot[channel]) cov_enable_commit++;
        if (!next_enable[channel] && m_enable[channel]) begin
          cov_disable_commit++;
          if (m_readout[channel].size() > 0 && m_queued[m_readout[channel][0]]) begin
            cov_disabled_stalled++;
          end
        end

        // context of the boundary-cycle event
        if (!ctx_in_slot[channel] || ctx_enable[channel] != next_enable[channel]
            || ctx_length[channel] != next_length[channel] || ctx_map[channel] != next_map[channel]
            || ctx_bank_valid[channel] != (new_accum[channel] >= 0)
            || (new_accum[channel] >= 0 && int'(ctx_bank[channel]) != new_accum[channel])) begin
          fail($sformatf(
               "channel %0d boundary context %0b %0b %s %05x %0b/%0d, expected %0b %s %05x %0d",
               channel,
               ctx_in_slot[channel],
               ctx_enable[channel],
               ctx_length[channel].name(),
               ctx_map[channel],
               ctx_bank_valid[channel],
               ctx_bank[channel],
               next_enable[channel],
               next_length[channel].name(),
               next_map[channel],
               new_accum[channel]
               ));
        end

        m_seq[channel] = m_in_slot[channel] ? m_seq[channel] + 1 : 0;
        m_in_slot[channel] = 1;
        m_enable[channel] = next_enable[channel];
        m_length[channel] = next_length[channel];
        m_map[channel] = next_map[channel];
      end else begin
        if (drained[channel] && m_drain_wait[channel]) begin
          m_drain_wait[channel] = 0;
          m_drain_bank[channel] = -1;
        end
        if (!m_live[channel] && ctx_in_slot[channel] && ctx_enable[channel]) begin
          if (ctx_bank_valid[channel]) begin
            fail($sformatf("channel %0d without banks offers bank %0d", channel, ctx_bank[channel]
                 ));
          end
          cov_dead_event_slot++;
        end
        if (ctx_in_slot[channel] != m_in_slot[channel] || ctx_enable[channel] != m_enable[channel]
            || ctx_length[channel] != m_length[channel] || ctx_map[channel] != m_map[channel]
            || ctx_bank_valid[channel] != (m_accum[channel] >= 0)
            || (m_accum[channel] >= 0 && int'(ctx_bank[channel]) != m_accum[channel])) begin
          fail($sformatf(
               "channel %0d slot context %0b %0b %s %05x %0b/%0d, expected %0b %0b %s %05x %0d",
               channel,
               ctx_in_slot[channel],
               ctx_enable[channel],
               ctx_length[channel].name(),
               ctx_map[channel],
               ctx_bank_valid[channel],
               ctx_bank[channel],
               m_in_slot[channel],
               m_enable[channel],
               m_length[channel].name(),
               m_map[channel],
               m_accum[channel]
               ));
        end
      end
      if (cfg_bus.boundary[channel] != boundary[channel]) begin
        fail($sformatf("channel %0d boundary not passed to the register block", channel));
      end
    end
    if (boundaries == NumChannels) cov_aligned++;
    if (seals > 1) cov_multi_seal++;

    // readout jobs
    if (job_bus.job_valid && job_ready) begin
      if (m_jobs.size() == 0) begin
        fail($sformatf("readout job for bank %0d without a sealed slot", job_bus.job_bank));
      end else begin
        job_t job;
        job = m_jobs.pop_front();
        if (int'(job_bus.job_channel) != job.channel || int'(job_bus.job_bank) != job.bank
            || job_bus.job_length != job.length || job_bus.job_map != job.map
            || job_bus.job_seq != SlotSeqWidth'(job.seq)) begin
          fail($sformatf(
               "readout job %0d/%0d/%s/%05x/%0d, expected %0d/%0d/%s/%05x/%0d",
               job_bus.job_channel,
               job_bus.job_bank,
               job_bus.job_length.name(),
               job_bus.job_map,
               job_bus.job_seq,
               job.channel,
               job.bank,
               job.length.name(),
               job.map,
               job.seq
               ));
        end
        if (m_draining[job.bank]) begin
          fail($sformatf("readout job for bank %0d before it drained", job.bank));
        end
        m_taken.push_back(job);
        cov_jobs++;
      end
    end
    if (m_jobs.size() > 0 && !m_draining[m_jobs[0].bank] && !job_bus.job_valid) begin
      job_wait++;
      if (job_wait > JobWaitLimit) begin
        fail($sformatf("readout job for bank %0d not offered", m_jobs[0].bank));
        job_wait = 0;
      end
    end else begin
      job_wait = 0;
    end
    if (job_done) begin
      if (m_taken.size() == 0 || m_taken[0].bank != int'(job_done_bank)) begin
        fail($sformatf("testbench done for bank %0d out of order", job_done_bank));
      end else begin
        void'(m_taken.pop_front());
      end
      next_queued[job_done_bank]  = 0;
      next_cleared[job_done_bank] = 1;
    end

    // exchange of the armed bank
    m_expect_armed = 0;
    m_arm_allowed  = 0;
    if (role_bus.armed_valid) begin
      int armed;
      int owner;
      bit armed_exchangeable;
      bit armed_idle;
      armed = int'(role_bus.armed_bank);
      owner = m_owner[armed];
      armed_exchangeable = exchangeable_now[armed];
      armed_idle = m_idle(armed);
      spare_on = m_chosen >= 0 && m_role[m_chosen] == RoleReady && pwr_on[m_chosen]
          && !pwr_fault[m_chosen] && !m_rose[m_chosen];
      if (rotation_enable && spare_on && armed_exchangeable && armed_idle && !boundary[owner]) begin
        int spare;
        spare = m_chosen;
        if (!m_live[owner]) begin
          fail($sformatf("bank %0d exchanged for channel %0d, which has no banks", armed, owner));
        end
        if (pwr_state[spare] != PowerOn || power_bus.want[spare] != WantOn) begin
          fail($sformatf(
               "spare %0d exchanged in power state %s, asked %s",
               spare,
               pwr_state[spare].name(),
               power_bus.want[spare].name()
               ));
        end
        if (last_pass[spare] >= 0 && now - last_pass[spare] > ready_wait_max) begin
          ready_wait_max = now - last_pass[spare];
        end
        if (first_exchange_at < 0) first_exchange_at = now;
        next_role[spare] = m_role[armed];
        next_owner[spare] = owner;
        next_cleared[spare] = 1;
        next_role[armed] = RoleTesting;
        next_cleared[armed] = 0;
        if (new_accum[owner] == armed) new_accum[owner] = spare;
        for (int index = 0; index < m_readout[owner].size(); index++) begin
          if (m_readout[owner][index] == armed) m_readout[owner][index] = spare;
        end
        m_chosen = -1;
        // a bank that had a power error in service is retired instead of tested
        if (pwr_fault[armed]) begin
          m_retire(armed, next_role, next_cleared);
          retired_now++;
        end else begin
          m_test_queue.push_back(armed);
          m_queue_wake.push_back(0);
          exchanged_now = 1;
        end
        m_entered[spare] = now;
        cov_exchange++;
        if (m_armed_accum) cov_accum_exchanged++;
        if (now - m_pair_pass_at <= longint'(EntryWindow) + 2) begin
          cov_pair_exchange++;
          m_pair_exchange_at = now;
          m_pair_entered = spare;
        end
        if (!m_enable[owner]) cov_exchange_disabled++;
        // PG-1: the exchange falls while the gating rule would apply to the chosen spare
        if (gate_spares && m_pace != 0 && !expired_now && !m_rose[spare]
            && now - m_role_since[spare] >= PowerSettle) begin
          cov_pg1++;
        end
        if (m_readout[owner].size() == 2) cov_exchange_second++;
      end else if (rotation_enable) begin
        if (boundary[owner]) cov_armed_boundary++;
        m_expect_armed = 1;
        m_expect_armed_bank = armed;
      end
    end else begin
      m_arm_allowed = rotation_enable && any_ready;
    end
    if (m_chosen >= 0 && (!rotation_enable || !role_bus.armed_valid)) m_chosen = -1;

    // no test before init_done has been seen
    if (test_start != '0 && !m_init_seen) begin
      fail($sformatf("test started on engines %b before init_done", test_start));
    end

    // bank tests: the starts follow from the state of the cycle before, engine 0 first
    begin
      int queue_index;
      bit any_start;
      any_start   = 0;
      queue_index = 0;
      for (int engine = 0; engine < NumSpares; engine++) begin
        bit expected;
        expected = m_expect_start[engine];
        if (test_start[engine] && m_retest_pending[engine] >= 0) begin
          if (int'(test_bank[engine]) != m_retest_pending[engine]) begin
            fail($sformatf(
                 "retest of bank %0d started on engine %0d, expected bank %0d",
                 test_bank[engine],
                 engine,
                 m_retest_pending[engine]
                 ));
          end
          if (test_wake[engine])
            fail($sformatf("retest on engine %0d marked as a wake check", engine));
          m_retest_pending[engine] = -1;
          m_retest_started[engine] = 1;
          m_engine_wake[engine] = 0;
          cov_engine_retests[engine]++;
          any_start = 1;
        end else if (test_start[engine] != expected) begin
          fail($sformatf("engine %0d start %0b, expected %0b", engine, test_start[engine], expected
               ));
        end else if (test_start[engine]) begin
          m_retest_started[engine] = 0;
          if (m_test_queue.size() == 0 || int'(test_bank[engine]) != m_test_queue[0]
              || int'(test_bank[engine]) != m_expect_bank[engine]) begin
            fail($sformatf(
                 "test of bank %0d started on engine %0d, expected the queue head",
                 test_bank[engine],
                 engine
                 ));
          end else begin
            m_engine_bank[engine] = m_test_queue.pop_front();
            m_engine_wake[engine] = m_queue_wake.pop_front();
            if (test_wake[engine] != m_engine_wake[engine]) begin
              fail($sformatf(
                   "test of bank %0d started with wake %0b, expected %0b",
                   test_bank[engine],
                   test_wake[engine],
                   m_engine_wake[engine]
                   ));
            end
          end
          queue_index++;
          cov_engine_tests[engine]++;
          any_start = 1;
        end
      end
      for (int engine = 0; engine < NumSpares; engine++) begin
        free_now[engine] = (m_engine_bank[engine] < 0) && !march_busy[engine];
      end
      if (any_start) begin
        start_wait = 0;
      end else begin
        bit waiting;
        waiting = 0;
        for (int engine = 0; engine < NumSpares; engine++) begin
          if (m_retest_pending[engine] >= 0 && !march_busy[engine]) waiting = 1;
          if (m_engine_bank[engine] < 0 && !march_busy[engine] && m_test_queue.size() > 0) begin
            waiting = 1;
          end
        end
        if (waiting && rotation_enable && m_init_seen) begin
          start_wait++;
          if (start_wait > StartWaitLimit) begin
            fail("bank test not started");
            start_wait = 0;
          end
        end else begin
          start_wait = 0;
        end
      end
    end

    // a retest that would start on a bank with a power error retires it instead
    for (int engine = 0; engine < NumSpares; engine++) begin
      if (m_retest_pending[engine] >= 0 && !march_busy[engine] && rotation_enable && m_init_seen
          && pwr_fault[m_retest_pending[engine]]) begin
        m_retire(m_retest_pending[engine], next_role, next_cleared);
        retired_now++;
        m_engine_bank[engine] = -1;
        m_retest_pending[engine] = -1;
      end
    end

    // ends: two passes in one cycle are counted lower bank first, failures join the order
    begin
      int passing[$];
      int ends;
      ends = 0;
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (march_done[engine] && m_engine_bank[engine] >= 0 && !m_engine_wait[engine]) begin
          int bank;
          bank = m_engine_bank[engine];
          ends++;
          if (pwr_fault[bank]) begin
            // a power error retires the bank at the end of its test or check, whatever the result
            if (!m_fault_prev[bank]) cov_fault_at_end++;
            m_retire(bank, next_role, next_cleared);
            retired_now++;
            m_engine_bank[engine] = -1;
          end else if (march_pass[engine] && m_engine_wake[engine]) begin
            // a passing wake check leaves test_seq and the test counter as they are
            next_role[bank] = RoleReady;
            m_waking[bank] = 0;
            m_engine_bank[engine] = -1;
            cov_wake_pass++;
            if (m_chosen == bank) cov_wake_chosen++;
          end else if (march_pass[engine]) begin
            passing.push_back(engine);
          end else begin
            if (m_engine_wake[engine]) begin
              m_wake_fails++;
              m_waking[bank] = 0;
              cov_wake_fail++;
              if (m_chosen == bank) m_chosen = -1;
            end
            m_engine_wait[engine] = 1;
            m_fail_order.push_back(engine);
            if (m_fail_order.size() + ((m_alloc_engine >= 0) ? 1 : 0) > 1) cov_two_failed++;
            verdict_plan[m_engine_bank[engine]] = RepairEnable && !m_retested[m_engine_bank[engine]]
                && (cov_retest_fail == 0 || force_retest || repair_step inside {[1 : 3]}
                    || $urandom_range(1, 0) == 1);
          end
        end else if (march_done[engine]) begin
          fail($sformatf("engine %0d done without a test", engine));
        end
      end
      if (ends > 1) cov_same_end++;
      if (passing.size() > 1) begin
        cov_same_pass++;
        m_pair_pass_at = now;
        if (m_engine_bank[passing[0]] > m_engine_bank[passing[1]]) begin
          int first;
          first = passing[0];
          passing[0] = passing[1];
          passing[1] = first;
        end
      end
      foreach (passing[index]) begin
        int bank;
        bank = m_engine_bank[passing[index]];
        next_role[bank] = RoleReady;
        next_cleared[bank] = 1;
        next_suspect[bank] = 0;
        m_tests_done++;
        m_test_seq[bank] = m_tests_done;
        if (first_pass_at < 0) first_pass_at = now;
        tests_passed[bank]++;
        if (phase == PhaseRotation) begin
          longint since;
          since = (last_pass[bank] >= 0) ? now - last_pass[bank] : now - rotation_start;
          if (since > rotation_interval_max) begin
            rotation_interval_max  = since;
            rotation_interval_bank = bank;
          end
        end
        last_pass[bank] = now;
        if (m_retested[bank]) cov_retest_pass++;
        m_retested[bank] = 0;
        m_engine_bank[passing[index]] = -1;
      end
    end

    // the allocator takes the oldest failed test
    if (repair_bus.take) begin
      if (m_fail_order.size() == 0 || m_alloc_engine >= 0) begin
        fail($sformatf(
             "failed test of bank %0d handed to the allocator out of turn", repair_bus.take_bank));
      end else begin
        int engine;
        engine = m_fail_order.pop_front();
        if (int'(repair_bus.take_engine) != engine
            || int'(repair_bus.take_bank) != m_engine_bank[engine]
            || repair_bus.take_retest != (m_retested[m_engine_bank[engine]]
                                          || m_fault_prev[m_engine_bank[engine]])) begin
          fail($sformatf(
               "allocator given engine %0d bank %0d retest %0b, expected engine %0d bank %0d retest %0b",
               repair_bus.take_engine,
               repair_bus.take_bank,
               repair_bus.take_retest,
               engine,
               m_engine_bank[engine],
               m_retested[m_engine_bank[engine]]
               ));
        end
        m_alloc_engine = engine;
      end
      take_wait = 0;
    end else if (m_fail_order.size() > 0 && m_alloc_engine < 0) begin
      take_wait++;
      if (take_wait > TakeWaitLimit) begin
        fail("failed test not handed to the allocator");
        take_wait = 0;
      end
    end
    if (verdict) begin
      int bank;
      bank = (m_alloc_engine >= 0) ? m_engine_bank[m_alloc_engine] : -1;
      if (bank < 0 || int'(verdict_bank) != bank) begin
        fail($sformatf("testbench verdict for bank %0d out of turn", verdict_bank));
      end else if (verdict_retest) begin
        m_retest_pending[m_alloc_engine] = bank;
        m_retested[bank] = 1;
        m_engine_wait[m_alloc_engine] = 0;
        cov_retest++;
      end else begin
        m_retire(bank, next_role, next_cleared);
        retired_now++;
        if (m_retested[bank]) cov_retest_fail++;
        m_engine_bank[m_alloc_engine] = -1;
        m_engine_wait[m_alloc_engine] = 0;
      end
      m_alloc_engine = -1;
    end

    // decisions of this cycle on the test queue: free engines take the head in engine order, and
    // a bank with a power error is retired instead of starting
    begin
      int index;
      int limit;
      index = 0;
      limit = m_test_queue.size() - (exchanged_now ? 1 : 0);
      for (int engine = 0; engine < NumSpares; engine++) begin
        m_expect_start[engine] = 0;
        if (free_now[engine] && rotation_enable && m_init_seen && index < limit) begin
          int bank;
          bank = m_test_queue[index];
          if (pwr_fault[bank]) begin
            m_retire(bank, next_role, next_cleared);
            retired_now++;
            m_test_queue.delete(index);
            m_queue_wake.delete(index);
            limit--;
          end else begin
            m_expect_start[engine] = 1;
            m_expect_bank[engine]  = bank;
            index++;
          end
        end
      end
    end
    m_free_seen  = free_now;
    m_queue_seen = m_test_queue.size() - (exchanged_now ? 1 : 0);
    m_run_seen   = rotation_enable && m_init_seen;

    // power errors: a ready spare is retired at once, a bank in service becomes suspect
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (pwr_fault[bank] && m_role[bank] == RoleReady) begin
        m_retire(bank, next_role, next_cleared);
        retired_now++;
      end
      if (pwr_fault[bank] && m_in_service(bank) && m_init_seen) m_power_suspect[bank] = 1;
    end
    if (m_chosen >= 0 && pwr_fault[m_chosen]) m_chosen = -1;
    if (retired_now > 1) cov_multi_retire++;

    // what the power unit decides on in this cycle: wake checks due, the choice and the wants
    power_expect(chosen_now, expired_now);
    begin
      int holding;
      holding = 0;
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (m_engine_bank[engine] >= 0) holding++;
      end
      if (holding == NumSpares) cov_both_testing++;
    end

    for (int bank = 0; bank < NumBanks; bank++) begin
      if (suspect[bank]) next_suspect[bank] = 1;
    end
    if (init_done && !m_init_seen) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (m_role[bank] == RoleAccum || m_role[bank] == RoleReadout) next_cleared[bank] = 1;
      end
      m_init_seen = 1;
      m_arm_at = now;
    end
    m_expired_prev = expired_now;
    m_urgent_prev = urgent_now;
    m_pace_prev = m_pace;
    m_pace = m_pace_stage;
    m_pace_stage = pace_next;
    if (!m_no_spare && !m_any_spare()) begin
      m_no_spare = 1;
      cov_no_spare++;
      expect_report(ErrNoSpare, 0, 0, now + NoSpareLatency);
    end

    for (int bank = 0; bank < NumBanks; bank++) begin
      if (next_role[bank] != m_role[bank]) m_role_since[bank] = now + 1;
    end
    m_exchange_test_prev = exchanged_now;
    for (int bank = 0; bank < NumBanks; bank++) m_fault_prev[bank] = pwr_fault[bank];
    m_role = next_role;
    m_owner = next_owner;
    m_draining = next_draining;
    m_queued = next_queued;
    m_cleared = next_cleared;
    m_suspect = next_suspect;
    m_accum = new_accum;

    // the load replaces the table of the cycle
    if (assign_load) begin
      if (m_init_seen) fail("testbench loaded the assignment after init_done");
      m_load();
      m_queue_seen = m_test_queue.size();
    end
  endfunction

  // checks and model, in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      observe_power();
      compare_view();
      check_power();
      check_roles();
      check_reports();
      model_step();
    end
  end

  // stimulus plans
  longint next_boundary[NumChannels];
  longint last_boundary[NumChannels];
  longint drain_at[NumChannels];
  int unsigned period_low;
  int unsigned period_high;
  bit aligned;
  longint aligned_at;
  longint mode_until;
  longint rotation_off_until;
  bit readout_busy;
  int readout_bank;
  int readout_channel;
  longint readout_done_at;
  bit readout_timed;
  longint march_done_at[NumSpares];
  bit march_plan_pass[NumSpares];
  longint verdict_due;
  bank_id_t verdict_take_bank;
  bit verdict_take_retest;
  int unsigned fail_next_tests;
  bit fail_all_tests;
  bit pair_ends;
  longint phase_until;
  longint load_cycle;
  int unsigned init_delay;
  int unsigned load_at;

  // power gating stimulus
  int unsigned slot_period;
  int unsigned march_low;
  int unsigned march_high;
  int unsigned fail_next_wakes;
  bit readout_stalls;
  bit gate_toggling;
  longint gate_toggle_at;
  bit pg1_stall;
  bit pg4_due;
  string fault_roles;
  int fault_index;
  longint fault_deadline;
  int fault_hold;
  longint fault_next_at;
  longint fault_release_at;
  bit pace_test;
  bit gate_test;

  // directed repair sequence: 1 waits for a test to fail, 2 holds it until the other engine starts
  // one, 3 runs the two retests, 4 is done
  localparam longint HeldTest = 64'h7fff_ffff_ffff_ffff;
  int repair_step;
  int repair_held;
  int unsigned repair_retests;
  bit march_plain[NumSpares];

  // the rotation and power phases run fixed slots and no random commits
  function automatic bit fixed_phase();
    return phase == PhaseRotation || phase == PhasePower;
  endfunction

  function automatic int unsigned pick_period();
    if (fixed_phase()) return slot_period;
    return $urandom_range(period_high, period_low);
  endfunction

  function automatic hist_len_e pick_length();
    case ($urandom_range(
        2, 0
    ))
      0: return Len1024;
      1: return Len2048;
      default: return Len4096;
    endcase
  endfunction

  function automatic longint readout_time();
    if (phase == PhasePower && pg1_stall && role_bus.armed_valid
        && int'(role_bus.armed_bank) == readout_bank) begin
      return $urandom_range(400, 100);
    end
    if (phase == PhasePower && readout_stalls && $urandom_range(4, 0) == 0) begin
      return $urandom_range(slot_period - 100, 100);
    end
    if (fixed_phase()) return $urandom_range(30, 10);
    if ($urandom_range(99, 0) < 4) return $urandom_range(2000, 300);
    return $urandom_range(30, 4);
  endfunction

  // two tests in flight: a test takes 158,000 of 85,000 cycles in the budget
  function automatic longint march_time();
    if (phase == PhasePower) return $urandom_range(march_high, march_low);
    if (phase == PhaseRotation)
      return $urandom_range(RotationSlot * 188 / 100, RotationSlot * 184 / 100);
    return $urandom_range(400, 60);
  endfunction

  // a bank in the role that a fault letter names, or -1: R ready spare, C chosen spare, H bank
  // under test, Q bank queued for a test, T bank waiting for its retest, A accumulate bank,
  // O readout bank, X retired bank, E bank whose test or check ends in the cycle of the error
  function automatic int fault_target(byte role, longint upcoming);
    int found;
    found = -1;
    case (role)
      "R": begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (m_role[bank] == RoleReady && bank != m_chosen && !pwr_fault[bank]) found = bank;
        end
      end
      "C": if (m_chosen >= 0 && (m_waking[m_chosen] || pwr_req[m_chosen])) found = m_chosen;
      "H": begin
        for (int engine = 0; engine < NumSpares; engine++) begin
          if (m_engine_bank[engine] >= 0 && march_busy[engine]
              && march_done_at[engine] > upcoming + 10) begin
            found = m_engine_bank[engine];
          end
        end
      end
      "Q": if (!rotation_enable && m_test_queue.size() > 0) found = m_test_queue[0];
      "T": begin
        for (int engine = 0; engine < NumSpares; engine++) begin
          if (!rotation_enable && m_retest_pending[engine] >= 0) found = m_retest_pending[engine];
        end
      end
      "A", "O": begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (m_role[bank] == ((role == "A") ? RoleAccum : RoleReadout) && m_live[m_owner[bank]]
              && m_enable[m_owner[bank]] && !pwr_fault[bank]) begin
            found = bank;
          end
        end
      end
      "X": begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (m_role[bank] == RoleRetired && !pwr_fault[bank]) found = bank;
        end
      end
      "E": begin
        for (int engine = 0; engine < NumSpares; engine++) begin
          if (m_engine_bank[engine] >= 0 && march_busy[engine]
              && march_done_at[engine] == upcoming + 1) begin
            found = m_engine_bank[engine];
          end
        end
      end
      default: fail($sformatf("unknown fault role %c", role));
    endcase
    return found;
  endfunction

  // power gating stimulus of the cycle: live gating changes, the suspect bank of PG-4, the steering
  // of PG-1 and the power errors of the fault list
  task automatic power_stimulus(longint upcoming);
    fault_set <= '0;

    if (phase == PhasePower && gate_toggling && upcoming >= gate_toggle_at) begin
      bit busy;
      busy = 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (m_role[bank] == RoleReady && pwr_req[bank] != pwr_ack[bank]) busy = 1;
      end
      // most changes land while a spare is entering or leaving
      if (busy || upcoming >= gate_toggle_at + 3000) begin
        gate_spares <= !gate_spares;
        if (busy) cov_gate_toggle_busy++;
        gate_toggle_at = upcoming +
            (gate_spares ? $urandom_range(1500, 200) : $urandom_range(4000, 800));
      end
    end

    // PG-4: an uncorrectable error in service while both spares are retained
    if (phase == PhasePower && pg4_due && !role_bus.armed_valid) begin
      int retained;
      retained = 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (m_role[bank] == RoleReady && pwr_req[bank] && pwr_ack[bank]) retained++;
      end
      if (retained == NumSpares && m_best_spare() >= 0) begin
        int victim;
        victim = -1;
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (m_in_service(bank) && now - m_entered[bank] > EntryWindow + 2) victim = bank;
        end
        if (victim >= 0) begin
          suspect[victim] <= 1'b1;
          pg4_due = 0;
          cov_pg4++;
        end
      end
    end

    // power errors by role, one letter after the other, some slots apart
    if (phase == PhaseFaults && fault_index < fault_roles.len() && upcoming >= fault_next_at) begin
      byte role;
      role = fault_roles[fault_index];
      if (role == "T" && fault_hold == 0 && fail_next_tests == 0 && m_retest_pending[0] < 0
          && m_retest_pending[1] < 0 && m_fail_order.size() == 0 && m_alloc_engine < 0) begin
        fail_next_tests = 1;
        force_retest = 1;
      end
      if ((role == "Q" || role == "T") && fault_hold == 0) begin
        // the bank is held back from its start by turning rotation off
        if ((role == "Q" && m_test_queue.size() > 0) || (role == "T" && (m_retest_pending[0] >= 0
            || m_retest_pending[1] >= 0))) begin
          rotation_enable <= 1'b0;
          fault_hold = 1;
        end
      end else begin
        int target;
        target = fault_target(role, upcoming);
        if (target < 0 && fault_hold != 0) begin
          // the bank started in the cycle in which rotation was turned off: try again
          fault_hold = 0;
          fault_release_at = upcoming;
        end else if (target >= 0) begin
          fault_set[target] <= 1'b1;
          case (role)
            "R": cov_fault_role[0]++;
            "C": cov_fault_role[1]++;
            "H", "E": cov_fault_role[2]++;
            "Q", "T": cov_fault_role[3]++;
            "A", "O": cov_fault_role[4]++;
            default: cov_fault_role[5]++;
          endcase
          $display("cycle %0d: power error on bank %0d, role %c", upcoming, target, role);
          fault_index++;
          fault_hold = 0;
          fault_release_at = upcoming + 20;
          fault_next_at = upcoming + $urandom_range(6000, 2000);
          fault_deadline = fault_next_at + 60000;
        end else if (upcoming > fault_deadline) begin
          fail($sformatf("no bank for the power error of role %c", role));
          fault_index++;
          fault_hold = 0;
          fault_deadline = upcoming + 60000;
        end
      end
    end
    if (phase == PhaseFaults && !rotation_enable && fault_hold == 0 && upcoming >= fault_release_at)
    begin
      rotation_enable <= 1'b1;
    end
  endtask

  // drive the next cycle from what the last cycle showed
  always @(posedge clk) begin
    longint upcoming;
    logic [NumChannels-1:0] boundary_next;
    logic [NumChannels-1:0] drained_next;
    upcoming = now + 1;
    now <= upcoming;
    boundary_next = '0;
    drained_next  = '0;

    if (rst_n && phase != PhaseInit) begin
      // slot boundaries
      if (phase == PhaseStress && upcoming >= mode_until) begin
        aligned = ($urandom_range(2, 0) == 0);
        mode_until = upcoming + $urandom_range(12000, 4000);
        if (aligned) begin
          aligned_at = upcoming + 1;
          for (int channel = 0; channel < NumChannels; channel++) begin
            if (last_boundary[channel] + MinSpacing > aligned_at) begin
              aligned_at = last_boundary[channel] + MinSpacing;
            end
          end
          for (int channel = 0; channel < NumChannels; channel++) begin
            next_boundary[channel] = aligned_at;
          end
        end
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (upcoming == next_boundary[channel] && phase != PhaseEnd) begin
          int unsigned delay;
          boundary_next[channel] = 1'b1;
          last_boundary[channel] = upcoming;
          delay = $urandom_range(DrainMax, 0);
          drain_at[channel] = upcoming + delay;
          if (!aligned) next_boundary[channel] = upcoming + pick_period();
        end
      end
      if (aligned && boundary_next != '0) begin
        aligned_at = upcoming + pick_period();
        for (int channel = 0; channel < NumChannels; channel++) begin
          next_boundary[channel] = aligned_at;
        end
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        drained_next[channel] = (upcoming == drain_at[channel]);
      end

      // configuration commits
      if (!fixed_phase() && $urandom_range(149, 0) == 0) begin
        int channel;
        channel = $urandom_range(NumChannels - 1, 0);
        if ($urandom_range(2, 0) == 0) begin
          next_enable[channel] <= !next_enable[channel] || ($urandom_range(3, 0) == 0);
        end
        if ($urandom_range(1, 0) == 0) next_length[channel] <= pick_length();
      end
      // the bin map needs no commit and may change before any boundary
      if (!fixed_phase() && $urandom_range(39, 0) == 0) begin
        next_map[$urandom_range(NumChannels-1, 0)] <= bin_map_t'($urandom());
      end
      if (!fixed_phase() && phase != PhaseFaults) begin
        if (upcoming == rotation_off_until) rotation_enable <= 1'b1;
        if ($urandom_range(9999, 0) == 0 && rotation_enable) begin
          rotation_enable <= 1'b0;
          rotation_off_until = upcoming + $urandom_range(1500, 200);
        end
      end

      // suspect banks
      suspect <= '0;
      if (!fixed_phase() && $urandom_range(2999, 0) == 0) begin
        suspect[$urandom_range(NumBanks-1, 0)] <= 1'b1;
      end
      power_stimulus(upcoming);
    end

    // readout engine
    job_done <= 1'b0;
    if (rst_n) begin
      if (readout_busy) begin
        job_ready <= 1'b0;
        if (!readout_timed && upcoming + 1 >= readout_done_at && !fixed_phase()
            && role_bus.armed_valid && int'(role_bus.armed_bank) == readout_bank
            && next_boundary[readout_channel] > upcoming
            && next_boundary[readout_channel] <= upcoming + 200
            && $urandom_range(
                3, 0
            ) != 0) begin
          readout_timed   = 1;
          readout_done_at = next_boundary[readout_channel] - $urandom_range(1, 0);
        end
        if (upcoming >= readout_done_at) begin
          job_done <= 1'b1;
          job_done_bank <= bank_id_t'(readout_bank);
          readout_busy = 0;
        end
      end else if (job_bus.job_valid && job_ready) begin
        readout_busy = 1;
        readout_timed = 0;
        readout_bank = int'(job_bus.job_bank);
        readout_channel = int'(job_bus.job_channel);
        readout_done_at = upcoming + readout_time();
        job_ready <= 1'b0;
      end else begin
        job_ready <= ($urandom_range(3, 0) != 0);
      end
    end

    // allocator: a verdict some cycles after each failed test it is given
    verdict <= 1'b0;
    if (rst_n && repair_bus.take) begin
      verdict_due = upcoming + $urandom_range(VerdictDelayMax, 1);
      verdict_take_bank = repair_bus.take_bank;
      verdict_take_retest = repair_bus.take_retest;
    end
    if (rst_n && verdict_due == upcoming) begin
      verdict <= 1'b1;
      verdict_retest <= verdict_plan[verdict_take_bank] && !verdict_take_retest;
      verdict_bank <= verdict_take_bank;
      verdict_due = -1;
    end

    // march engines; some tests are made to end in the same cycle as the other engine's
    march_done <= '0;
    if (rst_n) begin
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (march_busy[engine] && upcoming == march_done_at[engine]) begin
          march_done[engine] <= 1'b1;
          march_pass[engine] <= march_plan_pass[engine];
        end else if (march_busy[engine] && upcoming > march_done_at[engine]) begin
          march_busy[engine] <= 1'b0;
        end else if (test_start[engine]) begin
          int other;
          other = (engine + 1) % NumSpares;
          march_busy[engine] <= 1'b1;
          march_done_at[engine] = upcoming + march_time();
          if (test_wake[engine]) begin
            // wake checks, shortened
            march_done_at[engine]   = upcoming + $urandom_range(80, 20);
            march_plan_pass[engine] = !(fail_next_wakes > 0 || fail_all_tests);
            if (fail_next_wakes > 0) fail_next_wakes--;
          end else if (m_retest_started[engine]) begin
            march_plan_pass[engine] = !fail_all_tests;
          end else begin
            march_plan_pass[engine] = !(fail_next_tests > 0 || fail_all_tests);
            if (fail_next_tests > 0) fail_next_tests--;
          end
          if (!fixed_phase() && !test_wake[engine] && march_busy[other]
              && march_done_at[other] > upcoming + 20
              && (!march_plan_pass[engine] && !march_plan_pass[other] || pair_ends
                  || $urandom_range(
                  2, 0
              ) == 0)) begin
            march_done_at[engine] = march_done_at[other];
          end
          march_plain[engine] = !test_wake[engine] && !m_retest_started[engine];

          // directed repair: the next plain test fails, and it ends together with a failing
          // test on the other engine, which is either running already or held for
          if (repair_step == 1 && march_plain[engine]) begin
            march_plan_pass[engine] = 1'b0;
            if (march_busy[other] && march_plain[other] && march_done_at[other] > upcoming + 1)
            begin
              march_plan_pass[other] = 1'b0;
              march_done_at[engine] = march_done_at[other];
              repair_step = 3;
            end else begin
              march_done_at[engine] = HeldTest;
              repair_held = engine;
              repair_step = 2;
            end
          end else if (repair_step == 2 && march_plain[engine]) begin
            march_plan_pass[engine] = 1'b0;
            march_done_at[engine] = upcoming + march_time();
            march_done_at[repair_held] = march_done_at[engine];
            repair_step = 3;
          end else if (repair_step == 3 && m_retest_started[engine]) begin
            // the first retest passes and the second fails
            march_plan_pass[engine] = (repair_retests == 0);
            repair_retests++;
            if (repair_retests == 2) repair_step = 4;
          end
        end
      end
    end

    boundary <= boundary_next;
    drained  <= drained_next;
  end

  // the assignment inputs carry noise while load is low, which the bank map must ignore
  always @(posedge clk) begin
    if (now + 1 != load_cycle) begin
      assign_load <= 1'b0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        assign_role[bank]  <= bank_role_e'($urandom_range(4, 0));
        assign_owner[bank] <= channel_id_t'($urandom_range(NumChannels - 1, 0));
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        assign_accum[channel]   <= bank_id_t'($urandom_range(NumBanks - 1, 0));
        assign_readout[channel] <= bank_id_t'($urandom_range(NumBanks - 1, 0));
      end
      assign_live <= NumChannels'($urandom());
    end else begin
      assign_load <= 1'b1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        assign_role[bank]  <= plan_role[bank];
        assign_owner[bank] <= channel_id_t'(plan_owner[bank]);
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        assign_accum[channel]   <= bank_id_t'(plan_accum[channel]);
        assign_readout[channel] <= bank_id_t'(plan_readout[channel]);
        assign_live[channel]    <= plan_live[channel];
      end
    end
  end

  // pace: a program much shorter than a slot without pace, the register below the slot length,
  // a shorter slot, and a change of the lowest enabled channel
  task automatic run_pace_cases();
    phase = PhasePower;
    pace <= '0;
    gate_spares <= 1'b0;
    march_low  = 60;
    march_high = 120;
    repeat (slot_period * 3) @(posedge clk);
    ready_wait_max = 0;
    repeat (slot_period * 20) @(posedge clk);
    $display("pace: without pace and with short tests, a passed spare waited at most %0d cycles",
             ready_wait_max);
    if (ready_wait_max > 3 * slot_period) begin
      fail($sformatf("a passed spare waited %0d cycles for service", ready_wait_max));
    end

    slot_period = 2000;
    march_low   = 1500;
    march_high  = 2500;
    pace <= PaceWidth'(1);
    gate_spares <= 1'b1;
    repeat (slot_period * 12) @(posedge clk);
    slot_period = 600;
    march_low   = 900;
    march_high  = 1100;
    repeat (slot_period * 20) @(posedge clk);
    next_enable[0] <= 1'b0;
    repeat (slot_period * 8) @(posedge clk);
    next_enable[0] <= 1'b1;
    repeat (slot_period * 8) @(posedge clk);
    $display("pace: %0d slot measures, pace from the slot %0d cycles and from the register %0d",
             cov_slot_measures, cov_pace_slot, cov_pace_register);
    $display("pace: %0d paced armings, at least %0d cycles apart", cov_paced_arm, arm_gap_min);
    slot_period = RotationSlot;
    march_low   = 60;
    march_high  = 400;
  endtask

  // gating: PG-4 with both spares retained, PG-1 with the armed bank's readout stalled, gating
  // turned on and off live with slow handshakes, and wake checks that fail in the repair bench
  task automatic run_gate_cases();
    phase = PhasePower;
    pace <= PaceWidth'(1);
    gate_spares <= 1'b1;
    march_low = 1200;
    march_high = 1500;
    pwr_latency_min = 2;
    pwr_latency_max = 40;
    march_low = 100;
    march_high = 300;
    pg4_due = 1;
    repeat (slot_period * 30) @(posedge clk);
    if (pg4_due) fail("both spares never retained together");
    pg4_due = 0;
    slot_period = 1600;
    march_low = 2400;
    march_high = 3000;
    readout_stalls = 1;
    pg1_stall = 1;
    repeat (slot_period * 30) @(posedge clk);
    readout_stalls = 0;
    pg1_stall = 0;
    slot_period = RotationSlot;
    march_low = 1200;
    march_high = 1500;
    gate_toggling = 1;
    gate_toggle_at = now + 500;
    repeat (slot_period * 40) @(posedge clk);
    gate_toggling = 0;
    gate_spares <= 1'b1;
    if (RepairEnable) begin
      fail_next_wakes = 2;
      repeat (slot_period * 20) @(posedge clk);
    end
    pwr_latency_min = 1;
    pwr_latency_max = 6;
    march_low = 60;
    march_high = 400;
  endtask

  // repair: two failed tests waiting together, one on each engine, each given a retest, of which
  // the first passes and the second fails and retires its bank
  task automatic run_repair_cases();
    longint deadline;
    deadline = now + StressCycles / 2;
    repair_retests = 0;
    repair_step = 1;
    while (repair_step != 4 && now < deadline) @(posedge clk);
    if (repair_step != 4) fail($sformatf("repair sequence stopped at step %0d", repair_step));
    repair_step = 0;
  endtask

  task automatic start_boundaries(longint from, bit random_phase);
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (random_phase) begin
        next_boundary[channel] = from + $urandom_range(pick_period(), 1);
      end else begin
        next_boundary[channel] = from + 1;
      end
      if (next_boundary[channel] < last_boundary[channel] + MinSpacing) begin
        next_boundary[channel] = last_boundary[channel] + MinSpacing;
      end
    end
  endtask

  // watchdog
  initial begin
    longint unsigned limit;
    limit = CycleLimit;
    if ($test$plusargs(
            "pace_test"
        ) || $test$plusargs(
            "gate_test"
        ) || $test$plusargs(
            "faults="
        )) begin
      limit += PowerCycleLimit;
    end
    repeat (limit) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, limit);
    $fatal(1, "watchdog");
  end

  initial begin
    errors = 0;
    now = 0;
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = RepairEnable ? "tb_bank_map_repair" : "tb_bank_map";
    end
    phase = PhaseInit;
    rst_n = 1'b0;
    init_done = 1'b0;
    suspect = '0;
    boundary = '0;
    drained = '0;
    next_enable = '1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_length[channel] = pick_length();
      next_map[channel] = bin_map_t'($urandom());
      next_boundary[channel] = -1;
      last_boundary[channel] = -1000;
      drain_at[channel] = -1;
    end
    rotation_enable = 1'b1;
    job_ready = 1'b0;
    job_done = 1'b0;
    job_done_bank = '0;
    march_busy = '0;
    march_done = '0;
    march_pass = '0;
    verdict_take_bank = '0;
    for (int bank = 0; bank < NumBanks; bank++) verdict_plan[bank] = 0;
    verdict = 1'b0;
    verdict_retest = 1'b0;
    verdict_bank = '0;
    verdict_due = -1;
    readout_busy = 0;
    fail_next_tests = 0;
    fail_all_tests = 0;
    pair_ends = 0;
    aligned = 0;
    mode_until = 0;
    rotation_off_until = -1;
    arm_wait = 0;
    arm_wait_max = 0;
    start_wait = 0;
    job_wait = 0;
    rotation_interval_max = 0;
    rotation_interval_bank = -1;
    first_exchange_at = -1;
    first_pass_at = -1;
    cov_dead_boundary = 0;
    cov_dead_event_slot = 0;
    load_cycle = -1;
    gate_spares = 1'b0;
    gate_retired = 1'b1;
    pace = '0;
    fault_set = '0;
    pwr_latency_min = 1;
    pwr_latency_max = 6;
    slot_period = RotationSlot;
    march_low = 60;
    march_high = 400;
    fail_next_wakes = 0;
    readout_stalls = 0;
    gate_toggling = 0;
    gate_toggle_at = 0;
    pg1_stall = 0;
    pg4_due = 0;
    fault_index = 0;
    force_retest = 0;
    repair_step = 0;
    repair_held = -1;
    repair_retests = 0;
    march_plain = '{default: 1'b0};
    fault_hold = 0;
    fault_next_at = 0;
    fault_release_at = 0;
    fault_deadline = 0;
    arm_gap_min = 64'h7fff_ffff_ffff_ffff;
    ready_wait_max = 0;
    pace_test = $test$plusargs("pace_test");
    gate_test = $test$plusargs("gate_test");
    if (!$value$plusargs("faults=%s", fault_roles)) fault_roles = "";

    // the banks retired at boot, and the spares' role: ready after a boot test, else testing.
    // Retired banks with testing spares do not come from the boot controller, but they load a
    // test queue shorter than the engine count.
    if (!$value$plusargs("retire=%h", plan_retired)) plan_retired = '0;
    plan_boot_test = $test$plusargs("boot_test");
    plan_spare_testing = !plan_boot_test || $test$plusargs("spares_testing");
    if (plan_retired != '0 && !plan_boot_test && !$test$plusargs("spares_testing")) begin
      $fatal(1, "banks are retired at boot only by the boot test");
    end
    plan_assignment();
    m_reset();
    $display("assignment: %0d channels with banks, %0d spares %s, retired banks %h%s",
             plan_live_count, plan_spares, plan_spare_testing ? "testing" : "ready", plan_retired,
             plan_is_reset ? " (the reset assignment)" : "");

    // the load comes before init_done, often in the cycle right before it
    init_delay = $urandom_range(300, 60);
    load_at = ($urandom_range(1, 0) == 0) ? init_delay - 1 : $urandom_range(init_delay - 1, 0);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    load_cycle = now + 1 + load_at;
    repeat (init_delay) @(posedge clk);
    init_done <= 1'b1;
    repeat (2) @(posedge clk);

    // rotation at a fixed slot length, every bank tested within the bound. With a pace register
    // above the slot length and spares gated, the pace follows the slot.
    if (pace_test || gate_test) begin
      pace <= PaceWidth'(1);
      gate_spares <= 1'b1;
    end
    phase = PhaseRotation;
    rotation_start = now;
    start_boundaries(now, 1);
    repeat (RotationSlot * RotationSlots) @(posedge clk);
    rotation_end = now;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (plan_retired[bank] || plan_spares < NumSpares) begin
        // retired at boot, or one spare or none, for which the bound is not a target
      end else if (last_pass[bank] < 0) begin
        fail($sformatf("bank %0d never tested in the rotation phase", bank));
      end else if (rotation_end - last_pass[bank] > rotation_interval_max
                   && tests_passed[bank] < 2) begin
        rotation_interval_max  = rotation_end - last_pass[bank];
        rotation_interval_bank = bank;
      end
    end
    $display(
        "rotation: slot %0d cycles, longest test interval %0d cycles (%0.2f slots, bank %0d), %0d tests",
        RotationSlot, rotation_interval_max, real'(rotation_interval_max) / real'(RotationSlot),
        rotation_interval_bank, m_tests_done);
    if (plan_spares == NumSpares
        && rotation_interval_max > longint'(RotationBound) * RotationSlot) begin
      fail($sformatf(
           "a bank waited %0d cycles for its test, over %0d slots",
           rotation_interval_max,
           RotationBound
           ));
    end

    if (pace_test) run_pace_cases();
    if (gate_test) run_gate_cases();
    pace <= '0;
    gate_spares <= 1'b0;

    // random phases, aligned boundaries, stalls, commits, one failing test
    phase = PhaseStress;
    period_low = MinSpacing;
    period_high = 420;
    start_boundaries(now, 1);

    // directed: every test that starts while the other engine is busy ends with it, so that two
    // banks pass in one cycle, one of them is exchanged in at once and the next arming follows
    // while it is new in service
    pair_ends = 1;
    repeat (StressCycles / 4) @(posedge clk);
    pair_ends = 0;
    repeat (StressCycles / 4) @(posedge clk);
    if (RepairEnable && fault_roles.len() == 0) begin
      run_repair_cases();
    end else begin
      fail_next_tests = (RepairEnable || fault_roles.len() == 0) ? (RepairEnable ? 2 : 1) : 0;
    end
    repeat (StressCycles / 2) @(posedge clk);

    // power errors in the roles of the list, and failing wake checks, with spares gated while the
    // pace runs
    if (fault_roles.len() > 0 || gate_test) begin
      phase = PhaseFaults;
      period_low = 300;
      period_high = 500;
      pace <= PaceWidth'(1);
      gate_spares <= 1'b1;
      fault_deadline = now + 60000;
      if (gate_test) fail_next_wakes = RepairEnable ? 2 : 1;
      if (gate_test && RepairEnable) begin
        fail_next_tests = 2;
        pair_ends = 1;
      end
      while (fault_index < fault_roles.len()) @(posedge clk);
      repeat (20000) @(posedge clk);
      pair_ends = 0;
      rotation_enable <= 1'b1;
      pace <= '0;
      gate_spares <= 1'b0;
    end

    // the last spare fails, rotation stops, histogramming goes on
    phase = PhaseExhaust;
    fail_all_tests = 1;
    repeat (ExhaustCycles) @(posedge clk);
    // no boundary after the end, so that the reports of the last ones all come in
    phase = PhaseEnd;
    repeat (2) @(posedge clk);
    for (int cycle = 0; cycle < EndWaitLimit && m_reports.size() != 0; cycle++) @(posedge clk);

    $display(
        "coverage: overruns %0d, drained at boundary %0d, aligned cycles %0d, multi-seal cycles %0d",
        cov_overrun, cov_drained_at_boundary, cov_aligned, cov_multi_seal);
    $display(
        "coverage: exchanges %0d (disabled channel %0d, second readout bank %0d), armed at boundary %0d",
        cov_exchange, cov_exchange_disabled, cov_exchange_second, cov_armed_boundary);
    $display(
        "coverage: armed accumulate banks exchanged %0d, exchanges after two passes %0d, arming after them %0d",
        cov_accum_exchanged, cov_pair_exchange, cov_pair_rearm);
    $display(
        "coverage: armed bank done at boundary %0d, armed idle bank at boundary %0d, suspect armed %0d",
        cov_done_at_boundary, cov_done_before_boundary, cov_suspect_arm);
    $display(
        "coverage: length changes %0d, map changes %0d, enable commits %0d, disable commits %0d (stalled readout %0d)",
        cov_length_change, cov_map_change, cov_enable_commit, cov_disable_commit,
        cov_disabled_stalled);
    $display(
        "coverage: jobs %0d, tests %0d, retired %0d, no spare %0d, longest arming wait %0d cycles",
        cov_jobs, m_tests_done, cov_retire, cov_no_spare, arm_wait_max);
    $display(
        "coverage: both engines holding %0d cycles, ends in one cycle %0d, passes in one cycle %0d",
        cov_both_testing, cov_same_end, cov_same_pass);
    $display("coverage: failed tests waiting together %0d, tests per engine %0d %0d",
             cov_two_failed, cov_engine_tests[0], cov_engine_tests[1]);
    $display(
        "coverage: boundaries of channels without banks %0d, their enabled slot cycles %0d, first exchange at %0d, first pass at %0d",
        cov_dead_boundary, cov_dead_event_slot, first_exchange_at, first_pass_at);
    if (plan_spares == NumSpares && (cov_both_testing == 0 || cov_same_pass == 0
        || cov_engine_tests[0] == 0 || cov_engine_tests[1] == 0)) begin
      fail("a required two-engine case was not reached");
    end

    // the load: channels without banks see slots but no bank, ready spares rotate untested
    if (plan_live_count < NumChannels && (cov_dead_boundary == 0 || cov_dead_event_slot == 0)) begin
      fail("no enabled slot of a channel without banks");
    end
    if (plan_spares > 0 && !plan_spare_testing
        && (first_exchange_at < 0 || (first_pass_at >= 0 && first_pass_at <= first_exchange_at))) begin
      fail("a ready spare loaded at boot was not exchanged ahead of the first test");
    end
    if (plan_spares == 0 && (first_exchange_at >= 0 || m_tests_done != 0 || cov_no_spare != 0
        || !m_no_spare)) begin
      fail("rotation or a no-spare report without a spare");
    end
    if (RepairEnable && fault_roles.len() == 0) begin
      $display("coverage: retests %0d (engine 0 %0d, engine 1 %0d), passed %0d, failed %0d",
               cov_retest, cov_engine_retests[0], cov_engine_retests[1], cov_retest_pass,
               cov_retest_fail);
      if (cov_retest == 0 || cov_retest_pass == 0 || cov_retest_fail == 0 || cov_two_failed == 0
          || cov_engine_retests[0] == 0 || cov_engine_retests[1] == 0) begin
        fail("a required repair case was not reached");
      end
    end

    if (cov_overrun == 0 || cov_drained_at_boundary == 0 || cov_aligned == 0 || cov_multi_seal == 0
        || cov_length_change == 0 || cov_map_change == 0 || cov_disable_commit == 0
        || cov_enable_commit == 0) begin
      fail("a required case was not reached");
    end
    if (plan_spares > 0 && (cov_exchange == 0 || cov_retire != plan_spares || cov_no_spare != 1)) begin
      fail("a required case of rotation was not reached");
    end
    if (plan_spares == NumSpares && (cov_exchange_disabled == 0 || cov_done_at_boundary == 0
        || cov_done_before_boundary == 0 || cov_armed_boundary == 0 || cov_accum_exchanged == 0
        || cov_pair_exchange == 0 || cov_pair_rearm == 0 || cov_disabled_stalled == 0)) begin
      fail("a required case of two spares was not reached");
    end
    $display(
        "coverage: paced armings %0d, suspect armings within the pace %0d, gatings %0d (chosen retained %0d), wake checks %0d (passed %0d, failed %0d, of the chosen %0d)",
        cov_paced_arm, cov_urgent_arm, cov_retained, cov_chosen_retained, cov_woken, cov_wake_pass,
        cov_wake_fail, cov_wake_chosen);
    $display(
        "coverage: gating toggled during a handshake %0d, PG-1 exchanges %0d, PG-4 cases %0d, retired banks off %0d cycles, several retirements in a cycle %0d",
        cov_gate_toggle_busy, cov_pg1, cov_pg4, cov_retired_off, cov_multi_retire);
    $display(
        "coverage: power errors on ready %0d, chosen %0d, under test %0d, waiting %0d, in service %0d, retired %0d, at a test end %0d",
        cov_fault_role[0], cov_fault_role[1], cov_fault_role[2], cov_fault_role[3],
        cov_fault_role[4], cov_fault_role[5], cov_fault_at_end);
    foreach (fault_roles[index]) begin
      if (fault_roles[index] == "E" && cov_fault_at_end == 0) begin
        fail("no power error in the cycle of a test end");
      end
    end
    if (pace_test && (cov_pace_register == 0 || cov_pace_slot == 0 || cov_slot_measures < 3
        || cov_paced_arm == 0 || cov_retained == 0 || cov_woken == 0 || cov_wake_pass == 0)) begin
      fail("a required case of the pace was not reached");
    end
    if (gate_test && (cov_retained == 0 || cov_woken == 0 || cov_wake_pass == 0
        || cov_wake_fail == 0 || cov_wake_chosen == 0 || cov_gate_toggle_busy == 0 || cov_pg1 == 0
        || cov_pg4 == 0 || cov_urgent_arm == 0 || cov_chosen_retained == 0)) begin
      fail("a required case of gating was not reached");
    end
    if (plan_retired != '0 && gate_retired && cov_retired_off == 0) begin
      fail("no retired bank switched off");
    end
    foreach (m_reports[index]) begin
      fail($sformatf(
           "report %s mem %0d addr %0d never seen",
           m_reports[index].cls.name(),
           m_reports[index].mem,
           m_reports[index].addr
           ));
    end
    if (u_dut.u_checker.failures + u_dut.u_spare_checker.failures != 0) begin
      fail(
          $sformatf(
          "%0d checker assertions failed", u_dut.u_checker.failures + u_dut.u_spare_checker.failures
          ));
    end

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "tb_bank_map failed");
    end
  end

endmodule
