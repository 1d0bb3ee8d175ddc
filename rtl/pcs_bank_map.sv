module pcs_bank_map
  import pcs_pkg::*;
#(
    parameter  int unsigned NumChannels = 16,
    parameter  int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares,
    localparam int unsigned NumEngines  = NumBanks - 2 * NumChannels
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_done_i,
    input logic             [NumBanks-1:0] suspect_i,
          pcs_repair_if.map                repair,
          pcs_slot_if.map                  slot       [NumChannels],
          pcs_cfg_if.map                   cfg,
          pcs_role_if.map                  role,
          pcs_assign_if.map                assignment,
          pcs_job_if.map                   job,
          pcs_test_if.map                  test       [ NumEngines],
          pcs_power_if.map                 power,
          pcs_err_if.source                err
);

  localparam int unsigned ChannelBanks = 2 * NumChannels;
  localparam int unsigned QueueCountWidth = $clog2(NumEngines + 1);
  localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned OverrunWidth = 32;

  typedef logic [NumBanks-1:0] bank_set_t;
  typedef logic [OverrunWidth-1:0] overrun_count_t;
  typedef logic [SlotSeqWidth-1:0] slot_seq_t;
  typedef logic [TestSeqWidth-1:0] test_seq_t;
  typedef logic [EngineIdWidth-1:0] engine_id_t;

  function automatic bank_set_t bank_bit(bank_id_t bank);
    bank_set_t set;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      set[index] = (bank == bank_id_t'(index));
    end
    return set;
  endfunction

  function automatic logic channel_bit(logic [NumChannels-1:0] set, channel_id_t channel);
    logic value;
    value = 1'b0;
    for (int unsigned index = 0; index < NumChannels; index++) begin
      if (channel == channel_id_t'(index)) begin
        value = set[index];
      end
    end
    return value;
  endfunction

  // role table
  bank_role_e [NumBanks-1:0] role_q;
  bank_role_e [NumBanks-1:0] role_d;
  channel_id_t [NumBanks-1:0] owner_q;
  channel_id_t [NumBanks-1:0] owner_d;
  bank_set_t draining_q;
  bank_set_t draining_d;
  bank_set_t queued_q;
  bank_set_t queued_d;
  bank_set_t cleared_q;
  bank_set_t cleared_d;
  bank_set_t suspect_q;
  bank_set_t suspect_d;
  test_seq_t [NumBanks-1:0] test_seq_q;
  test_seq_t [NumBanks-1:0] test_seq_d;

  // channel state, kept by the slots unit
  logic [NumChannels-1:0] live_q;
  logic [NumChannels-1:0] in_slot_q;
  logic [NumChannels-1:0] enable_q;
  hist_len_e [NumChannels-1:0] length_q;
  bin_map_t [NumChannels-1:0] map_q;
  slot_seq_t [NumChannels-1:0] seq_q;
  overrun_count_t [NumChannels-1:0] overruns_q;
  logic [NumChannels-1:0] accum_valid_q;
  bank_id_t [NumChannels-1:0] accum_bank_q;
  bank_id_t [NumChannels-1:0] oldest_q;
  logic [NumChannels-1:0] second_valid_q;
  bank_id_t [NumChannels-1:0] second_q;
  logic [NumChannels-1:0] oldest_idle_q;
  logic [NumChannels-1:0] second_idle_q;
  logic [NumChannels-1:0] next_valid_q;
  bank_id_t [NumChannels-1:0] next_bank_q;
  logic [NumChannels-1:0] drain_wait_q;
  logic [NumChannels-1:0] drain_pending_q;
  bank_id_t [NumChannels-1:0] drain_bank_q;

  // rotation
  logic armed_valid_q;
  bank_id_t armed_bank_q;
  bank_set_t armed_set_q;
  test_seq_t tests_done_q;
  logic no_spare_q;
  logic init_seen_q;

  // bank tests on the march engines
  logic [NumEngines-1:0] test_busy;
  logic [NumEngines-1:0] test_done;
  logic [NumEngines-1:0] test_pass;
  logic [NumEngines-1:0] test_start;
  logic [NumEngines-1:0] held;
  bank_id_t [NumEngines-1:0] held_bank;
  logic [NumEngines-1:0] engine_pass;
  logic [NumEngines-1:0] test_wake;
  bank_set_t wake_fail_set;
  logic [QueueCountWidth-1:0] wake_fail_count;
  bank_set_t wake_end_set;
  bank_id_t [NumEngines-1:0] test_queue;
  logic [QueueCountWidth-1:0] test_count;
  logic [NumEngines-1:0] verdict_wait;
  logic [NumEngines-1:0] retest_wait;
  engine_id_t [NumEngines-1:0] fail_order;
  logic [QueueCountWidth-1:0] fail_count;
  logic alloc_busy;
  engine_id_t alloc_engine;
  bank_id_t retire_bank;
  test_seq_t [NumBanks-1:0] pass_seq;
  bank_set_t under_test;
  engine_id_t [NumBanks-1:0] test_engine;

  // boundary decisions
  logic [NumChannels-1:0] boundary;
  logic [NumChannels-1:0] drained;
  logic [NumChannels-1:0] seal;
  logic [NumChannels-1:0] take;
  logic [NumChannels-1:0] overrun;

  // per-bank views of the registered table
  bank_set_t is_accum;
  bank_set_t is_readout;
  bank_set_t is_testing;
  bank_set_t is_ready;
  bank_set_t idle;
  bank_set_t in_service;
  bank_set_t exchangeable;
  bank_set_t owner_enable;

  // events of this cycle, one bit per bank
  bank_set_t seal_set;
  bank_set_t seal_drain_set;
  bank_set_t take_set;
  bank_set_t drained_set;
  bank_set_t done_set;
  bank_set_t pass_set;
  bank_set_t fail_set;
  bank_set_t init_set;
  logic init_rise;
  bank_set_t exchange_out_set;
  bank_set_t exchange_in_set;
  bank_set_t exchange_retire_set;
  bank_set_t wake_pass_set;
  bank_set_t wake_set;

  bank_set_t spare_set;
  bank_id_t spare_bank;
  logic spare_ok;
  logic armed_idle;
  logic armed_fault;
  logic exchange;
  logic exchange_test;
  bank_role_e exchange_role;
  channel_id_t exchange_owner;
  logic arm;

  logic retire;
  bank_set_t test_retire_set;
  bank_set_t ready_retire_set;
  bank_set_t retire_pending;
  logic any_spare;
  logic no_spare_rise;

  // role assignment from the boot controller
  logic load;
  bank_set_t load_testing;
  bank_set_t load_ready;
  bank_set_t load_service;
  bank_set_t load_entered;

  // power gating
  logic [PaceCycleWidth-1:0] pace_cycles;
  logic slot_measured;
  logic [PaceCycleWidth-1:0] slot_cycles;
  logic chosen_valid;
  logic wake;
  bank_id_t wake_bank;
  bank_set_t waking;
  bank_set_t power_suspect_q;
  logic [31:0] wake_fails;

  logic job_order_overflow;
  logic [NumChannels-1:0] job_channel_overflow;
  logic report_overrun_lost;

  // slot interface
  logic [NumChannels-1:0] ctx_in_slot;
  logic [NumChannels-1:0] ctx_enable;
  hist_len_e [NumChannels-1:0] ctx_length;
  bin_map_t [NumChannels-1:0] ctx_map;
  logic [NumChannels-1:0] ctx_bank_valid;
  bank_id_t [NumChannels-1:0] ctx_bank;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_slot
    assign boundary[channel] = slot[channel].boundary;
    assign drained[channel] = slot[channel].drained;
    assign slot[channel].in_slot = ctx_in_slot[channel];
    assign slot[channel].enable = ctx_enable[channel];
    assign slot[channel].length = ctx_length[channel];
    assign slot[channel].bin_map = ctx_map[channel];
    assign slot[channel].bank_valid = ctx_bank_valid[channel];
    assign slot[channel].bank = ctx_bank[channel];
  end

  assign cfg.boundary = boundary;

  // registered views
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      is_accum[bank] = (role_q[bank] == RoleAccum);
      is_readout[bank] = (role_q[bank] == RoleReadout);
      is_testing[bank] = (role_q[bank] == RoleTesting);
      is_ready[bank] = (role_q[bank] == RoleReady);
      idle[bank] = !draining_q[bank] && cleared_q[bank] && !queued_q[bank];
      owner_enable[bank] = channel_bit(enable_q, owner_q[bank]);
      in_service[bank] = is_accum[bank] || is_readout[bank];
      exchangeable[bank] = is_readout[bank] || (is_accum[bank] && !owner_enable[bank]);
    end
  end

  // exchange with the chosen spare. The boundary comes late in the cycle, so it is looked up
  // once, through the armed bank's owner.
  assign armed_idle = |(armed_set_q & exchangeable & idle);
  assign armed_fault = |(armed_set_q & power.fault);
  assign exchange = armed_valid_q && cfg.rotation_enable && spare_ok && armed_idle && !channel_bit(
      boundary, exchange_owner
  );
  assign exchange_test = exchange && !armed_fault;

  always_comb begin
    logic [$bits(bank_role_e)-1:0] role_bits;
    role_bits = '0;
    exchange_owner = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      role_bits |= {$bits(bank_role_e) {armed_set_q[bank]}} & $bits(bank_role_e)'(role_q[bank]);
      exchange_owner |= {ChannelIdWidth{armed_set_q[bank]}} & owner_q[bank];
    end
    exchange_role = bank_role_e'(role_bits);
  end

  assign exchange_out_set = exchange ? armed_set_q : '0;
  assign exchange_in_set = exchange ? spare_set : '0;
  assign exchange_retire_set = (exchange && armed_fault) ? armed_set_q : '0;

  // bank tests: one queue, one test in flight per engine, failed tests to the allocator in order
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_test
    assign test_busy[engine] = test[engine].busy;
    assign test_done[engine] = test[engine].done;
    assign test_pass[engine] = test[engine].pass;
    assign test[engine].start = test_start[engine];
    assign test[engine].bank = held_bank[engine];
    assign test[engine].boot = 1'b0;
    assign test[engine].spare_rows = 1'b0;
    assign test[engine].skip_rows = '0;
    assign test[engine].wake = test_wake[engine];
  end

  pcs_bank_map_tests #(
      .NumBanks  (NumBanks),
      .NumEngines(NumEngines),
      .FirstSpare(ChannelBanks)
  ) u_tests (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .run_i            (cfg.rotation_enable && init_seen_q),
      .load_i           (load),
      .load_testing_i   (load_testing),
      .enter_i          (exchange_test || wake),
      .enter_bank_i     (exchange_test ? armed_bank_q : wake_bank),
      .enter_wake_i     (!exchange_test),
      .fault_i          (power.fault),
      .busy_i           (test_busy),
      .done_i           (test_done),
      .pass_i           (test_pass),
      .start_o          (test_start),
      .held_o           (held),
      .bank_o           (held_bank),
      .wake_o           (test_wake),
      .pass_o           (engine_pass),
      .pass_set_o       (pass_set),
      .pass_seq_o       (pass_seq),
      .wake_pass_set_o  (wake_pass_set),
      .wake_fail_set_o  (wake_fail_set),
      .wake_fail_count_o(wake_fail_count),
      .wake_end_set_o   (wake_end_set),
      .under_test_o     (under_test),
      .test_engine_o    (test_engine),
      .tests_done_o     (tests_done_q),
      .retire_o         (retire),
      .retire_bank_o    (retire_bank),
      .retire_set_o     (test_retire_set),
      .take_o           (repair.take),
      .take_engine_o    (repair.take_engine),
      .take_bank_o      (repair.take_bank),
      .take_retest_o    (repair.take_retest),
      .verdict_i        (repair.verdict),
      .verdict_retest_i (repair.retest),
      .queue_o          (test_queue),
      .queue_count_o    (test_count),
      .wait_o           (verdict_wait),
      .again_o          (retest_wait),
      .order_o          (fail_order),
      .order_count_o    (fail_count),
      .alloc_o          (alloc_busy),
      .alloc_engine_o   (alloc_engine)
  );

  // every retirement of the cycle, reported one a cycle
  assign fail_set = test_retire_set | ready_retire_set | exchange_retire_set;

  // no bank left to rotate
  assign any_spare = |(is_ready | is_testing);
  assign no_spare_rise = !any_spare && !no_spare_q;

  // a load without a spare sets the flag without a report, because the boot controller reports it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      no_spare_q <= 1'b0;
    end else if (load) begin
      no_spare_q <= !(|(load_ready | load_testing));
    end else begin
      no_spare_q <= no_spare_q || !any_spare;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
    end else begin
      init_seen_q <= init_seen_q || init_done_i;
    end
  end

  // role assignment at the end of boot. A load marks only the ready banks as cleared, and the
  // accumulate and readout banks are marked at init_done as after a reset, so a load of the reset
  // assignment leaves the reset state as it is.
  assign load = assignment.load;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      load_testing[bank] = (assignment.role[bank] == RoleTesting);
      load_ready[bank] = (assignment.role[bank] == RoleReady);
      load_service[bank] = (assignment.role[bank] == RoleAccum)
          || (assignment.role[bank] == RoleReadout);
    end
  end

  // banks entering service at a load are not armed for four cycles, as after an exchange
  assign load_entered = load ? (load_service & ~in_service) : '0;

  // role table update
  assign done_set = job.done ? bank_bit(job.done_bank) : '0;
  assign init_rise = init_done_i && !init_seen_q;
  assign init_set = init_rise ? (is_accum | is_readout) : '0;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      role_d[bank]  = role_q[bank];
      owner_d[bank] = owner_q[bank];
      if (seal_set[bank]) begin
        role_d[bank] = RoleReadout;
      end
      if (take_set[bank]) begin
        role_d[bank] = RoleAccum;
      end
      if (exchange_out_set[bank]) begin
        role_d[bank] = RoleTesting;
      end
      if (exchange_in_set[bank]) begin
        role_d[bank]  = exchange_role;
        owner_d[bank] = exchange_owner;
      end
      if (wake_set[bank]) begin
        role_d[bank] = RoleTesting;
      end
      if (pass_set[bank] || wake_pass_set[bank]) begin
        role_d[bank] = RoleReady;
      end
      if (fail_set[bank]) begin
        role_d[bank] = RoleRetired;
      end
      test_seq_d[bank] = pass_set[bank] ? pass_seq[bank] : test_seq_q[bank];
    end
    draining_d = seal_drain_set | (draining_q & ~drained_set);
    queued_d = seal_set | (queued_q & ~done_set);
    cleared_d = init_set | done_set | exchange_in_set | pass_set | wake_pass_set
        | (cleared_q & ~(seal_set | exchange_out_set | fail_set));
    suspect_d = suspect_i | (suspect_q & ~pass_set);
    if (load) begin
      role_d = assignment.role;
      owner_d = assignment.owner;
      test_seq_d = '0;
      draining_d = '0;
      queued_d = '0;
      cleared_d = load_ready;
      suspect_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bank < ChannelBanks) begin
          role_q[bank]  <= (bank % 2 == 0) ? RoleAccum : RoleReadout;
          owner_q[bank] <= channel_id_t'(bank / 2);
        end else begin
          role_q[bank]  <= RoleTesting;
          owner_q[bank] <= '0;
        end
        test_seq_q[bank] <= '0;
      end
      draining_q <= '0;
      queued_q   <= '0;
      cleared_q  <= '0;
      suspect_q  <= '0;
    end else begin
      role_q     <= role_d;
      owner_q    <= owner_d;
      draining_q <= draining_d;
      queued_q   <= queued_d;
      cleared_q  <= cleared_d;
      suspect_q  <= suspect_d;
      test_seq_q <= test_seq_d;
    end
  end

  // slot and bank state of each channel
  pcs_bank_map_slots #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary),
      .drained_i          (drained),
      .next_enable_i      (cfg.next_enable),
      .next_length_i      (cfg.next_length),
      .next_map_i         (cfg.next_map),
      .done_i             (job.done),
      .done_bank_i        (job.done_bank),
      .init_i             (init_rise),
      .exchange_i         (exchange),
      .exchange_owner_i   (exchange_owner),
      .exchange_bank_i    (armed_bank_q),
      .spare_bank_i       (spare_bank),
      .load_i             (load),
      .load_live_i        (assignment.live),
      .load_accum_bank_i  (assignment.accum_bank),
      .load_readout_bank_i(assignment.readout_bank),
      .ctx_in_slot_o      (ctx_in_slot),
      .ctx_enable_o       (ctx_enable),
      .ctx_length_o       (ctx_length),
      .ctx_map_o          (ctx_map),
      .ctx_bank_valid_o   (ctx_bank_valid),
      .ctx_bank_o         (ctx_bank),
      .seal_o             (seal),
      .take_o             (take),
      .overrun_o          (overrun),
      .seal_set_o         (seal_set),
      .seal_drain_set_o   (seal_drain_set),
      .take_set_o         (take_set),
      .drained_set_o      (drained_set),
      .live_o             (live_q),
      .in_slot_o          (in_slot_q),
      .enable_o           (enable_q),
      .length_o           (length_q),
      .map_o              (map_q),
      .seq_o              (seq_q),
      .overruns_o         (overruns_q),
      .accum_valid_o      (accum_valid_q),
      .accum_bank_o       (accum_bank_q),
      .oldest_o           (oldest_q),
      .second_valid_o     (second_valid_q),
      .second_o           (second_q),
      .oldest_idle_o      (oldest_idle_q),
      .second_idle_o      (second_idle_q),
      .next_valid_o       (next_valid_q),
      .next_bank_o        (next_bank_q),
      .drain_wait_o       (drain_wait_q),
      .drain_pending_o    (drain_pending_q),
      .drain_bank_o       (drain_bank_q)
  );

  // readout jobs
  pcs_bank_map_jobs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_jobs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seal_i            (seal),
      .seal_bank_i       (accum_bank_q),
      .seal_length_i     (length_q),
      .seal_map_i        (map_q),
      .seal_seq_i        (seq_q),
      .draining_i        (draining_q),
      .job_valid_o       (job.job_valid),
      .job_ready_i       (job.job_ready),
      .job_channel_o     (job.job_channel),
      .job_bank_o        (job.job_bank),
      .job_length_o      (job.job_length),
      .job_map_o         (job.job_map),
      .job_seq_o         (job.job_seq),
      .order_overflow_o  (job_order_overflow),
      .channel_overflow_o(job_channel_overflow)
  );

  // error reports
  pcs_bank_map_report #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_report (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .retire_i        (fail_set),
      .no_spare_i      (no_spare_rise),
      .overrun_i       (overrun),
      .overrun_bank_i  (oldest_q),
      .valid_o         (err.valid),
      .class_o         (err.err_class),
      .mem_o           (err.mem),
      .addr_o          (err.addr),
      .syndrome_o      (err.syndrome),
      .retire_pending_o(retire_pending),
      .retire_valid_o  (repair.free),
      .retire_bank_o   (repair.free_bank),
      .overrun_lost_o  (report_overrun_lost)
  );

  // power gating: pace, spare choice, power wants, wake checks and power errors
  pcs_bank_map_power #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_power (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_rise_i      (init_rise),
      .init_seen_i      (init_seen_q),
      .rotation_i       (cfg.rotation_enable),
      .gate_spares_i    (cfg.gate_spares),
      .gate_retired_i   (cfg.gate_retired),
      .pace_i           (cfg.pace),
      .boundary_i       (boundary),
      .enable_i         (enable_q),
      .role_i           (role_q),
      .suspect_i        (suspect_q),
      .test_seq_i       (test_seq_q),
      .tests_done_i     (tests_done_q),
      .entered_i        (exchange_in_set | load_entered),
      .load_i           (load),
      .load_role_i      (assignment.role),
      .exchange_i       (exchange),
      .enter_busy_i     (exchange_test),
      .retire_i         (fail_set),
      .wake_fail_i      (wake_fail_set),
      .wake_fail_count_i(wake_fail_count),
      .wake_end_i       (wake_end_set),
      .want_o           (power.want),
      .state_i          (power.state),
      .on_i             (power.on),
      .fault_i          (power.fault),
      .arm_o            (arm),
      .armed_valid_o    (armed_valid_q),
      .armed_bank_o     (armed_bank_q),
      .armed_set_o      (armed_set_q),
      .pace_cycles_o    (pace_cycles),
      .slot_measured_o  (slot_measured),
      .slot_cycles_o    (slot_cycles),
      .chosen_valid_o   (chosen_valid),
      .chosen_bank_o    (spare_bank),
      .chosen_set_o     (spare_set),
      .spare_ok_o       (spare_ok),
      .wake_o           (wake),
      .wake_bank_o      (wake_bank),
      .wake_set_o       (wake_set),
      .waking_o         (waking),
      .power_suspect_o  (power_suspect_q),
      .ready_retire_o   (ready_retire_set),
      .wake_fails_o     (wake_fails)
  );

  // role view
  assign role.role = role_q;
  assign role.owner = owner_q;
  assign role.draining = draining_q;
  assign role.queued = queued_q;
  assign role.cleared = cleared_q;
  assign role.suspect = suspect_q;
  assign role.test_seq = test_seq_q;
  assign role.under_test = under_test;
  assign role.test_engine = test_engine;
  assign role.armed_valid = armed_valid_q;
  assign role.armed_bank = armed_bank_q;
  assign role.no_spare = no_spare_q;
  assign role.tests_done = tests_done_q;
  assign role.in_slot = in_slot_q;
  assign role.enable = enable_q;
  assign role.length = length_q;
  assign role.bin_map = map_q;
  assign role.accum_valid = accum_valid_q;
  assign role.accum_bank = accum_bank_q;
  assign role.slot_seq = seq_q;
  assign role.overruns = overruns_q;
  assign role.power_suspect = power_suspect_q;
  assign role.waking = waking;
  assign role.chosen_valid = chosen_valid;
  assign role.chosen_bank = spare_bank;
  assign role.pace_cycles = pace_cycles;
  assign role.slot_measured = slot_measured;
  assign role.slot_cycles = slot_cycles;
  assign role.wake_fails = wake_fails;

  // the fail details belong to the repair allocator and the boot controller, the overflow flags
  // and the allocator's bank to the bound checker
  logic [NumEngines-1:0] unused_fail;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_unused
    assign unused_fail[engine] = ^{
      test[engine].fail_count,
      test[engine].fail_overflow,
      test[engine].fail_word,
      test[engine].fail_rows
    };
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = ^{
    unused_fail, job_order_overflow, job_channel_overflow, report_overrun_lost, repair.bank,
    test_queue, test_count, verdict_wait, retest_wait, fail_order, fail_count, alloc_busy,
    alloc_engine, retire, retire_bank, retire_pending, power.ret
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
