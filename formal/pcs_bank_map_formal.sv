module pcs_bank_map_formal
  import pcs_pkg::*;
#(
    localparam int unsigned NumChannels = 2,
    localparam int unsigned NumBanks = 2 * NumChannels + NumSpares
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done_i,
    input logic                           load_i,
    input logic         [   NumBanks-1:0] suspect_i,
    input logic         [NumChannels-1:0] slot_start_i,
    input logic         [NumChannels-1:0] drained_i,
    input logic         [NumChannels-1:0] next_enable_i,
    input hist_len_e    [NumChannels-1:0] next_length_i,
    input logic                           rotation_enable_i,
    input logic                           job_ready_i,
    input logic                           done_i,
    input bank_id_t                       done_bank_i,
    input logic         [  NumSpares-1:0] test_done_i,
    input logic         [  NumSpares-1:0] test_pass_i,
    input logic                           verdict_i,
    input logic                           retest_i,
    input logic                           gate_spares_i,
    input logic                           gate_retired_i,
    input logic         [  PaceWidth-1:0] pace_i,
    input power_state_e [   NumBanks-1:0] power_state_i,
    input logic         [   NumBanks-1:0] power_on_i,
    input logic         [   NumBanks-1:0] power_fault_i
);

  localparam int unsigned SpareBanks = NumBanks - 2 * NumChannels;
  localparam int unsigned NumEngines = SpareBanks;

  // slot starts of one channel at least SlotGap cycles apart, drained at most DrainMax
  // cycles after its boundary, where the engine takes a fixed eight and the slots 64
  localparam int unsigned DrainMax = 3;
  localparam int unsigned SlotGap = DrainMax + 1;

  pcs_repair_if #(.NumEngines(NumEngines)) repair ();
  pcs_slot_if slot[NumChannels] ();
  pcs_cfg_if #(.NumChannels(NumChannels)) cfg ();
  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels),
      .NumEngines (NumEngines)
  ) role ();
  pcs_assign_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) assignment ();
  pcs_job_if job ();
  pcs_test_if test[NumEngines] ();
  pcs_err_if err ();
  pcs_power_if #(.NumBanks(NumBanks)) power ();

  logic [NumChannels-1:0] boundary;

  // march engine models: busy from the start pulse to the done pulse
  logic [NumEngines-1:0] march_busy_q;
  logic [NumEngines-1:0] test_start;
  bank_id_t [NumEngines-1:0] test_bank;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assign test[engine].busy = march_busy_q[engine];
    assign test[engine].done = test_done_i[engine];
    assign test[engine].pass = test_pass_i[engine];
    assign test[engine].fail_count = '0;
    assign test[engine].fail_overflow = 1'b0;
    assign test_start[engine] = test[engine].start;
    assign test_bank[engine] = test[engine].bank;
  end

  // allocator model: a verdict on the failed test it was given
  bank_id_t verdict_bank_q;

  assign repair.verdict = verdict_i;
  assign repair.retest = retest_i;
  assign repair.bank = verdict_bank_q;

  assign cfg.next_enable = next_enable_i;
  assign cfg.next_length = next_length_i;
  assign cfg.rotation_enable = rotation_enable_i;
  assign cfg.gate_spares = gate_spares_i;
  assign cfg.gate_retired = gate_retired_i;
  assign cfg.pace = pace_i;
  assign power.state = power_state_i;
  assign power.ret = '0;
  assign power.on = power_on_i;
  assign power.fault = power_fault_i;

  // the boot controller's load, of the reset assignment
  assign assignment.load = load_i;
  assign assignment.live = '1;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_assignment
    if (bank < 2 * NumChannels) begin : g_channel_bank
      assign assignment.role[bank]  = (bank % 2 == 0) ? RoleAccum : RoleReadout;
      assign assignment.owner[bank] = channel_id_t'(bank / 2);
    end else begin : g_spare_bank
      assign assignment.role[bank]  = RoleTesting;
      assign assignment.owner[bank] = '0;
    end
  end

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_assignment_channel
    assign assignment.accum_bank[channel]   = bank_id_t'(2 * channel);
    assign assignment.readout_bank[channel] = bank_id_t'(2 * channel + 1);
  end

  assign job.job_ready = job_ready_i;
  assign job.done = done_i;
  assign job.done_bank = done_bank_i;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_slot
    assign boundary[channel] = slot_start_i[channel] && init_done_i;
    assign slot[channel].boundary = boundary[channel];
    assign slot[channel].drained = drained_i[channel];
  end

  pcs_bank_map #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .suspect_i  (suspect_i),
      .repair     (repair),
      .slot       (slot),
      .cfg        (cfg),
      .role       (role),
      .assignment (assignment),
      .job        (job),
      .test       (test),
      .power      (power),
      .err        (err)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // environment state: slot spacing, drain due, march verdict due
  logic                   init_q;
  logic                   loaded_q;
  logic [            2:0] since_start_q [NumChannels];
  logic [NumChannels-1:0] drain_due_q;
  logic                   verdict_due_q;
  logic [   NumBanks-1:0] fault_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
      loaded_q <= 1'b0;
      drain_due_q <= '0;
      march_busy_q <= 1'b0;
      verdict_due_q <= 1'b0;
      verdict_bank_q <= '0;
      fault_q <= '0;
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        since_start_q[channel] <= '1;
      end
    end else begin
      init_q   <= init_done_i;
      loaded_q <= loaded_q || load_i;
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        if (boundary[channel]) begin
          since_start_q[channel] <= '0;
        end else if (since_start_q[channel] != '1) begin
          since_start_q[channel] <= since_start_q[channel] + 1'b1;
        end
        drain_due_q[channel] <= (boundary[channel] || drain_due_q[channel]) && !drained_i[channel];
      end
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (test_start[engine]) begin
          march_busy_q[engine] <= 1'b1;
        end else if (test_done_i[engine]) begin
          march_busy_q[engine] <= 1'b0;
        end
      end
      verdict_due_q <= repair.take || (verdict_due_q && !verdict_i);
      fault_q <= power_fault_i;
      if (repair.take) begin
        verdict_bank_q <= repair.take_bank;
      end
    end
  end

  // the environment follows the rules stated for it, and is free otherwise
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (init_q) begin
      assume (init_done_i);
    end
    if (load_i) begin
      assume (!init_done_i && !init_q && !loaded_q);
    end
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      if (slot_start_i[channel] && init_done_i) begin
        assume (since_start_q[channel] >= 3'(SlotGap - 1));
      end
      if (drained_i[channel]) begin
        assume (drain_due_q[channel] || boundary[channel]);
      end
      if (drain_due_q[channel] && since_start_q[channel] >= 3'(DrainMax)) begin
        assume (drained_i[channel]);
      end
    end
    if (done_i) begin
      assume (u_map.queued_q[done_bank_i] && !u_map.draining_q[done_bank_i]);
    end
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      if (test_done_i[engine]) begin
        assume (march_busy_q[engine] && !test_start[engine]);
      end
    end
    if (verdict_i) begin
      assume (verdict_due_q);
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (fault_q[bank]) begin
        assume (power_fault_i[bank]);
      end
      if (power_on_i[bank]) begin
        assume (power_state_i[bank] == PowerOn && !power_fault_i[bank]);
      end
    end
  end

  // banks in service, how long each has been in service (saturating, and long at reset), and
  // the arming and rotation state of the cycle before
  localparam int unsigned EntryWindow = 4;
  localparam int unsigned RunWidth = 3;

  logic [NumBanks-1:0] in_service;
  logic [NumBanks-1:0] exchangeable;
  logic [NumBanks-1:0] bank_idle;
  logic [NumBanks-1:0] bank_boundary;
  logic [NumBanks-1:0][RunWidth-1:0] service_run_q;
  logic armed_prev_q;
  bank_role_e [NumBanks-1:0] role_prev_q;
  logic rotation_prev_q;
  logic [NumBanks-1:0] retire_set_prev_q;
  logic [NumBanks-1:0] retire_pending_prev_q;
  logic search_in_service;
  logic search_settled;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      in_service[bank] = u_map.role_q[bank] == RoleAccum || u_map.role_q[bank] == RoleReadout;
      exchangeable[bank] = u_map.role_q[bank] == RoleReadout
          || (u_map.role_q[bank] == RoleAccum && !u_map.enable_q[u_map.owner_q[bank]]);
      bank_idle[bank] = !u_map.draining_q[bank] && u_map.cleared_q[bank] && !u_map.queued_q[bank];
      bank_boundary[bank] = boundary[u_map.owner_q[bank]];
    end
    search_in_service = 1'b0;
    search_settled = 1'b0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (u_map.u_power.search_bank == bank_id_t'(bank)) begin
        search_in_service = in_service[bank];
        search_settled = service_run_q[bank] >= RunWidth'(EntryWindow);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      service_run_q <= '1;
      armed_prev_q <= 1'b0;
      role_prev_q <= '0;
      rotation_prev_q <= 1'b0;
      retire_set_prev_q <= '0;
      retire_pending_prev_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (!in_service[bank]) begin
          service_run_q[bank] <= '0;
        end else if (service_run_q[bank] != '1) begin
          service_run_q[bank] <= service_run_q[bank] + 1'b1;
        end
      end
      armed_prev_q <= u_map.armed_valid_q;
      role_prev_q <= u_map.role_q;
      rotation_prev_q <= rotation_enable_i;
      retire_set_prev_q <= u_map.fail_set;
      retire_pending_prev_q <= u_map.retire_pending;
    end
  end

  // derived views of the role table
  logic [NumChannels-1:0][2:0] accum_count;
  logic [2:0] spare_count;

  always_comb begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      accum_count[channel] = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (u_map.role_q[bank] == RoleAccum && u_map.owner_q[bank] == channel_id_t'(channel)) begin
          accum_count[channel] = accum_count[channel] + 1'b1;
        end
      end
    end
    spare_count = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (u_map.role_q[bank] == RoleTesting || u_map.role_q[bank] == RoleReady ||
          u_map.role_q[bank] == RoleRetired) begin
        spare_count = spare_count + 1'b1;
      end
    end
  end

  // invariants that make the proof inductive, each a rule of the table
  logic [NumChannels-1:0][2:0] owned_count;
  logic [2:0] testing_count;

  always_comb begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      owned_count[channel] = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if ((u_map.role_q[bank] == RoleAccum || u_map.role_q[bank] == RoleReadout) &&
            u_map.owner_q[bank] == channel_id_t'(channel)) begin
          owned_count[channel] = owned_count[channel] + 1'b1;
        end
      end
    end
    testing_count = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (u_map.role_q[bank] == RoleTesting) begin
        testing_count = testing_count + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        assert (owned_count[channel] == 3'd2);
        assert (u_map.accum_valid_q[channel] != u_map.second_valid_q[channel]);
        assert (u_map.role_q[u_map.oldest_q[channel]] == RoleReadout);
        assert (u_map.owner_q[u_map.oldest_q[channel]] == channel_id_t'(channel));
        if (u_map.second_valid_q[channel]) begin
          assert (u_map.role_q[u_map.second_q[channel]] == RoleReadout);
          assert (u_map.owner_q[u_map.second_q[channel]] == channel_id_t'(channel));
          assert (u_map.second_q[channel] != u_map.oldest_q[channel]);
        end
        assert (u_map.next_bank_q[channel] == ((u_map.accum_valid_q[channel] &&
            !u_map.enable_q[channel]) ? u_map.accum_bank_q[channel] : u_map.oldest_q[channel]));
        assert (u_map.next_valid_q[channel] == ((u_map.accum_valid_q[channel] &&
            !u_map.enable_q[channel]) || u_map.idle[u_map.oldest_q[channel]]));
        assert (u_map.oldest_idle_q[channel] == u_map.idle[u_map.oldest_q[channel]]);
        if (u_map.second_valid_q[channel]) begin
          assert (u_map.second_idle_q[channel] == u_map.idle[u_map.second_q[channel]]);
        end
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        assert (u_map.role_q[bank] <= RoleRetired);
        assert (u_map.owner_q[bank] < channel_id_t'(NumChannels));
        if (u_map.draining_q[bank] || u_map.queued_q[bank]) begin
          assert (u_map.role_q[bank] == RoleReadout);
        end
        if (u_map.draining_q[bank]) begin
          assert (u_map.queued_q[bank]);
        end
        if (u_map.queued_q[bank]) begin
          assert (!u_map.cleared_q[bank] && init_q);
        end
        if (u_map.role_q[bank] == RoleReady) begin
          assert (u_map.cleared_q[bank]);
        end
      end
      assert (32'(testing_count) == 32'(u_map.test_count) + 32'($countones(u_map.held)));
      assert (u_map.live_q == '1);
      assert (u_map.init_seen_q == init_q);

      // before init_done no test has started, so no bank is ready and none is armed
      if (!init_q) begin
        assert (u_map.held == '0 && march_busy_q == '0 && test_start == '0);
        assert (u_map.verdict_wait == '0 && u_map.retest_wait == '0);
        assert (u_map.fail_count == '0 && !u_map.alloc_busy);
        assert (u_map.is_ready == '0 && !u_map.armed_valid_q);
        assert (u_map.in_slot_q == '0 && u_map.enable_q == '0 && u_map.second_valid_q == '0);
      end
      if (32'(u_map.test_count) == 32'd2) begin
        assert (u_map.test_queue[0] != u_map.test_queue[1]);
      end
      assert (u_map.armed_set_q == (u_map.armed_valid_q ? u_map.bank_bit(u_map.armed_bank_q) : '0));
      assert (u_map.armed_bank_q < bank_id_t'(NumBanks));
      for (int unsigned index = 0; index < SpareBanks; index++) begin
        assert (u_map.test_queue[index] < bank_id_t'(NumBanks));
      end
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        assert (!(u_map.verdict_wait[engine] || u_map.retest_wait[engine]) || u_map.held[engine]);
        assert (!(u_map.verdict_wait[engine] && u_map.retest_wait[engine]));
        assert (u_map.held_bank[engine] < bank_id_t'(NumBanks));
        if (u_map.verdict_wait[engine] || u_map.retest_wait[engine]) begin
          assert (!march_busy_q[engine] && !test_start[engine]);
        end
        if (march_busy_q[engine] || test_start[engine]) begin
          assert (u_map.held[engine]);
        end
      end

      // failed tests: in the order or with the allocator, never both, never twice
      assert (32'(u_map.fail_count) <= 32'(NumEngines));
      assert (32'($countones(u_map.verdict_wait)) == 32'(u_map.fail_count) + 32'(u_map.alloc_busy));
      for (int unsigned index = 0; index < NumEngines; index++) begin
        if (32'(index) < 32'(u_map.fail_count)) begin
          assert (u_map.verdict_wait[u_map.fail_order[index]]);
          assert (!u_map.alloc_busy || u_map.fail_order[index] != u_map.alloc_engine);
        end
      end
      if (32'(u_map.fail_count) == 32'd2) begin
        assert (u_map.fail_order[0] != u_map.fail_order[1]);
      end
      if (u_map.alloc_busy) begin
        assert (u_map.verdict_wait[u_map.alloc_engine]);
        assert (verdict_due_q || repair.take);
      end else begin
        assert (!verdict_due_q && !repair.take);
      end
      if (repair.take) begin
        assert (u_map.alloc_busy && repair.take_engine == u_map.alloc_engine);
        assert (repair.take_bank == u_map.held_bank[u_map.alloc_engine]);
      end
      if (verdict_due_q) begin
        assert (verdict_bank_q == u_map.held_bank[u_map.alloc_engine]);
      end
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        assert (u_map.accum_bank_q[channel] < bank_id_t'(NumBanks));
        assert (u_map.oldest_q[channel] < bank_id_t'(NumBanks));
        assert (u_map.second_q[channel] < bank_id_t'(NumBanks));
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned channel = 0; channel < NumChannels; channel++) begin
          if (u_map.owner_q[bank] == channel_id_t'(channel) && u_map.role_q[bank] == RoleAccum) begin
            assert (u_map.accum_valid_q[channel] && u_map.accum_bank_q[channel] == bank_id_t'(bank));
          end
          if (u_map.owner_q[bank] == channel_id_t'(channel) &&
              u_map.role_q[bank] == RoleReadout) begin
            assert (u_map.oldest_q[channel] == bank_id_t'(bank) ||
                (u_map.second_valid_q[channel] && u_map.second_q[channel] == bank_id_t'(bank)));
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // at most one accumulate bank per channel, and the channel's own view agrees
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        assert (accum_count[channel] <= 3'd1);
        if (u_map.accum_valid_q[channel]) begin
          assert (u_map.role_q[u_map.accum_bank_q[channel]] == RoleAccum);
          assert (u_map.owner_q[u_map.accum_bank_q[channel]] == channel_id_t'(channel));
        end
      end
      assert (spare_count == 3'(SpareBanks));

      // a bank under test is in testing and belongs to the one engine that holds it
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (u_map.held[engine]) begin
          assert (u_map.role_q[u_map.held_bank[engine]] == RoleTesting);
          assert (u_map.under_test[u_map.held_bank[engine]]);
          assert (u_map.test_engine[u_map.held_bank[engine]] == 1'(engine));
        end
        if (test_start[engine]) begin
          assert (u_map.role_q[test_bank[engine]] == RoleTesting);
        end
      end
      if (u_map.held[0] && u_map.held[1]) begin
        assert (u_map.held_bank[0] != u_map.held_bank[1]);
      end
      assert (32'($countones(u_map.under_test)) == 32'($countones(u_map.held)));

      // the test queue holds only testing banks, none of them under test
      for (int unsigned index = 0; index < SpareBanks; index++) begin
        if (32'(index) < 32'(u_map.test_count)) begin
          assert (u_map.role_q[u_map.test_queue[index]] == RoleTesting);
          assert (!u_map.under_test[u_map.test_queue[index]]);
        end
      end
      assert (32'(u_map.test_count) <= 32'(SpareBanks));

      // exchange of the armed bank with the chosen spare, ready and on, exactly in the first cycle
      // in which the armed bank is exchangeable, idle and its channel has no boundary
      if (u_map.exchange) begin
        assert (u_map.armed_valid_q && rotation_enable_i);
        assert ((u_map.armed_set_q & exchangeable) != '0);
        assert ((u_map.armed_set_q & bank_idle) != '0);
        assert ((u_map.armed_set_q & bank_boundary) == '0);
        assert ((u_map.spare_set & u_map.is_ready & power_on_i & ~power_fault_i) != '0);
      end
      if (u_map.armed_valid_q && rotation_enable_i && u_map.spare_ok &&
          (u_map.armed_set_q & exchangeable & bank_idle & ~bank_boundary) != '0) begin
        assert (u_map.exchange);
      end

      // the chosen spare of an arming is ready or under its wake check, and asked to be on
      if (u_map.chosen_valid) begin
        assert (u_map.armed_valid_q);
        assert (u_map.spare_set == u_map.bank_bit(u_map.spare_bank));
        assert ((u_map.spare_set & (u_map.is_ready | u_map.waking)) != '0);
        assert (u_map.power.want[u_map.spare_bank] == WantOn);
      end else begin
        assert (u_map.spare_set == '0);
      end
      assert (u_map.spare_bank < bank_id_t'(NumBanks));
      // a waking bank waits for its wake check in the queue or is under it on an engine
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        logic wake_listed;
        wake_listed = 1'b0;
        for (int unsigned index = 0; index < SpareBanks; index++) begin
          if (32'(index) < 32'(u_map.test_count) && u_map.test_queue[index] == bank_id_t'(bank)
              && u_map.u_tests.queue_wake_q[index]) begin
            wake_listed = 1'b1;
          end
        end
        for (int unsigned engine = 0; engine < NumEngines; engine++) begin
          if (u_map.held[engine] && u_map.held_bank[engine] == bank_id_t'(bank)
              && u_map.test_wake[engine] && !u_map.verdict_wait[engine]
              && !u_map.retest_wait[engine]) begin
            wake_listed = 1'b1;
          end
        end
        assert (u_map.waking[bank] == wake_listed);
        if (u_map.waking[bank]) begin
          assert (u_map.role_q[bank] == RoleTesting);
        end
        // a bank with a power error never returns to ready
        if (fault_q[bank] && role_prev_q[bank] != RoleReady) begin
          assert (u_map.role_q[bank] != RoleReady);
        end
      end
      assert ((u_map.armed_set_q & (u_map.armed_set_q - 1'b1)) == '0);

      // only a bank in service is armed, never one that entered service in the last four
      // cycles
      if (u_map.armed_valid_q) begin
        assert ((u_map.armed_set_q & in_service) != '0);
      end
      if (u_map.arm) begin
        assert (search_in_service && search_settled);
      end
      if (u_map.armed_valid_q && !armed_prev_q) begin
        assert ((u_map.armed_set_q & in_service) != '0);
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          if (u_map.armed_set_q[bank]) begin
            assert (service_run_q[bank] > RunWidth'(EntryWindow));
          end
        end
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (in_service[bank] && service_run_q[bank] < RunWidth'(EntryWindow)) begin
          assert (u_map.u_power.entered_q[service_run_q[bank]][bank]);
        end
      end

      // a retirement waits as a pending bit, and one pending retirement is reported every cycle
      if (retire_pending_prev_q != '0) begin
        assert (err.valid && err.err_class == ErrRetire);
        assert (err.mem < mem_id_t'(NumBanks) && retire_pending_prev_q[err.mem]);
      end
      assert ((retire_set_prev_q & ~u_map.retire_pending) == '0);

      // rotation off: nothing armed and no test started
      if (!rotation_prev_q) begin
        assert (!u_map.armed_valid_q);
        assert (test_start == '0);
      end
    end
  end

  // reachability of the cases that the proof covers
  always_comb begin
    if (rst_ni) begin
      cover (u_map.exchange && u_map.exchange_role == RoleReadout);
      cover (u_map.exchange && u_map.exchange_role == RoleAccum);
      cover (u_map.exchange && u_map.exchange_role == RoleReadout && u_map.enable_q != '0);
      cover (u_map.armed_valid_q && (u_map.armed_set_q & ~exchangeable) != '0);
      cover (u_map.armed_valid_q && (u_map.armed_set_q & bank_boundary) != '0);
      cover (u_map.engine_pass == 2'b11);
      cover (u_map.held == 2'b11);
      cover (u_map.fail_count == 2'd2);
      cover (u_map.retest_wait[1]);
      cover (u_map.retire);
      cover (u_map.overrun != '0);
      cover ((u_map.seal & u_map.take) != '0);
      cover (u_map.no_spare_q);
      cover (loaded_q && u_map.exchange);
      cover (u_map.wake);
      cover (u_map.exchange && u_map.armed_fault);
      cover (u_map.ready_retire_set != '0);
      cover (u_map.test_retire_set != '0 && !u_map.retire);
    end
  end

endmodule
