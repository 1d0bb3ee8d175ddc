module tb_rotation;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int unsigned NumChannels = 16;
  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam int unsigned RotationTarget = 40;
  localparam int unsigned DrainDelay = 8;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned PaceLimit = 65535;
  localparam int unsigned AnswerSlack = 64;
  localparam int unsigned MeasureSlack = 16;
  localparam int unsigned SettleCycles = 64;

  logic clk;
  logic rst_n;
  longint now;
  int unsigned errors;

  // run settings
  longint unsigned slot_cycles;
  int unsigned tests_wanted;
  int unsigned exchanges_wanted;
  longint unsigned cycle_limit;
  string test_name;
  bit trace;
  int retire_bank;
  bit ready_spares;

  // power gating in force, and the latency range of the acknowledge model in cycles
  bit gate_spares;
  bit gate_retired;
  int unsigned pace_register;
  int unsigned power_timeout;
  int unsigned latency_min;
  int unsigned latency_max;

  // ten time units per cycle, so that the acknowledge can change between two edges
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // units under test: the bank map, both march engines, the router with the banks, the allocator
  pcs_slot_if slot_bus[NumChannels] ();
  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels),
      .NumEngines (NumSpares)
  ) role_bus ();
  pcs_assign_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) assign_bus ();
  pcs_job_if job_bus ();
  pcs_test_if test_bus[NumSpares] ();
  pcs_repair_if #(.NumEngines(NumSpares)) repair_bus ();
  pcs_err_if map_err_bus ();
  pcs_err_if power_err_bus ();
  pcs_err_if march_err_bus[NumSpares] ();
  pcs_err_if repair_err_bus ();
  pcs_bank_if accum_bank_bus[NumChannels] ();
  pcs_bank_if readout_bank_bus ();
  pcs_bank_if #(.AddrWidth(pcs_pkg::PhysAddrWidth)) march_bank_bus[NumSpares] ();
  pcs_inject_if inject_bus ();
  pcs_cam_if cam_bus ();
  pcs_rowmap_if #(.NumBanks(NumBanks)) rowmap_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();

  logic bank_init_done;
  logic init_done;
  logic [CamEntries-1:0] cam_valid;
  bank_id_t [CamEntries-1:0] cam_bank;
  bank_addr_t [CamEntries-1:0] cam_word;

  pcs_bank_map #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_map (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .suspect_i  ('0),
      .repair     (repair_bus),
      .slot       (slot_bus),
      .cfg        (cfg_bus),
      .role       (role_bus),
      .assignment (assign_bus),
      .job        (job_bus),
      .test       (test_bus),
      .power      (power_bus),
      .err        (map_err_bus)
  );

  // bank power controller between the bank map's wants and the acknowledge model below
  logic [NumBanks-1:0] bank_pwr_req;
  logic [NumBanks-1:0] bank_pwr_ret;
  logic [NumBanks-1:0] bank_pwr_ack;
  logic power_alarm;

  pcs_power #(
      .NumBanks(NumBanks)
  ) u_power (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg           (cfg_bus),
      .power         (power_bus),
      .bank_pwr_req_o(bank_pwr_req),
      .bank_pwr_ret_o(bank_pwr_ret),
      .bank_pwr_ack_i(bank_pwr_ack),
      .err           (power_err_bus),
      .alarm_o       (power_alarm)
  );

  // role assignment, loaded once before init_done: the reset assignment, or with +ready_spares
  // the one after a boot test that every bank passed, whose spares are ready
  logic assign_load;

  assign assign_bus.load = assign_load;
  assign assign_bus.live = '1;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_assignment
    if (bank < 2 * NumChannels) begin : g_channel_bank
      assign assign_bus.role[bank]  = (bank % 2 == 0) ? RoleAccum : RoleReadout;
      assign assign_bus.owner[bank] = channel_id_t'(bank / 2);
    end else begin : g_spare_bank
      assign assign_bus.role[bank]  = ready_spares ? RoleReady : RoleTesting;
      assign assign_bus.owner[bank] = '0;
    end
  end

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_assignment_channel
    assign assign_bus.accum_bank[channel]   = bank_id_t'(2 * channel);
    assign assign_bus.readout_bank[channel] = bank_id_t'(2 * channel + 1);
  end

  pcs_bank_router #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_router (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .role         (role_bus),
      .accum        (accum_bank_bus),
      .readout      (readout_bank_bus),
      .march        (march_bank_bus),
      .inject       (inject_bus),
      .power        (power_bus),
      .clear_start_i(power_bus.boot_done),
      .clear_skip_i ('0),
      .init_done_o  (bank_init_done),
      .cam          (cam_bus),
      .rowmap       (rowmap_bus)
  );

  // no row repair and no boot connections
  assign rowmap_bus.active = 1'b0;
  assign rowmap_bus.test_valid = '0;
  assign rowmap_bus.test_bank = '0;
  assign rowmap_bus.wr_en = 1'b0;
  assign rowmap_bus.wr_bank = '0;
  assign rowmap_bus.wr_spare = 1'b0;
  assign rowmap_bus.wr_entry = '0;

  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_march
    pcs_march u_march (
        .clk_i (clk),
        .rst_ni(rst_n),
        .cfg   (cfg_bus),
        .test  (test_bus[engine]),
        .bank  (march_bank_bus[engine]),
        .err   (march_err_bus[engine])
    );
  end

  pcs_repair #(
      .NumEngines(NumSpares)
  ) u_repair (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test       (test_bus),
      .map        (repair_bus),
      .cam        (cam_bus),
      .err        (repair_err_bus),
      .cam_valid_o(cam_valid),
      .cam_bank_o (cam_bank),
      .cam_word_o (cam_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= bank_init_done;
    end
  end

  // default configuration from the package, every channel enabled at 1,024 bins
  assign cfg_bus.next_enable = '1;
  assign cfg_bus.next_length = '0;
  assign cfg_bus.next_map = '0;
  assign cfg_bus.rotation_enable = 1'b1;
  assign cfg_bus.tte_enable = 1'b0;
  assign cfg_bus.scrub_enable = 1'b0;
  assign cfg_bus.march_last = DefaultMarchLast;
  assign cfg_bus.march_backgrounds = DefaultMarchBackgrounds;
  assign cfg_bus.tte_program = '0;
  assign cfg_bus.tte_last = '0;
  assign cfg_bus.scrub_interval = '0;
  assign cfg_bus.gate_spares = gate_spares;
  assign cfg_bus.gate_retired = gate_retired;
  assign cfg_bus.pace = PaceWidth'(pace_register);
  assign cfg_bus.power_timeout = PowerTimeoutWidth'(power_timeout);

  for (genvar element = 0; element < MaxElements; element++) begin : g_program
    assign cfg_bus.march_program[element] = default_march_element(element);
  end

  assign inject_bus.bank_wr_arm = 1'b0;
  assign inject_bus.bank_rd_arm = 1'b0;
  assign inject_bus.bank_sel = '0;
  assign inject_bus.bank_addr = '0;
  assign inject_bus.bank_mask = '0;
  assign inject_bus.ref_wr_arm = 1'b0;
  assign inject_bus.ref_rd_arm = 1'b0;
  assign inject_bus.ref_addr = '0;
  assign inject_bus.ref_mask = '0;

  // channels: slot starts at staggered phases, drained a fixed delay later, no events
  logic [NumChannels-1:0] boundary;
  logic [NumChannels-1:0] drained;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    assign slot_bus[channel].boundary = boundary[channel];
    assign slot_bus[channel].drained = drained[channel];
    assign accum_bank_bus[channel].rd_en = 1'b0;
    assign accum_bank_bus[channel].rd_bank = '0;
    assign accum_bank_bus[channel].rd_addr = '0;
    assign accum_bank_bus[channel].wr_en = 1'b0;
    assign accum_bank_bus[channel].wr_bank = '0;
    assign accum_bank_bus[channel].wr_addr = '0;
    assign accum_bank_bus[channel].wr_data = '0;
  end

  longint first_boundary;

  always @(posedge clk) begin
    logic [NumChannels-1:0] boundary_next;
    logic [NumChannels-1:0] drained_next;
    boundary_next = '0;
    drained_next  = '0;
    if (rst_n && first_boundary >= 0) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        longint phase;
        phase = first_boundary + longint'(channel) * longint'(slot_cycles / NumChannels);
        if (now + 1 >= phase && (now + 1 - phase) % longint'(slot_cycles) == 0) begin
          boundary_next[channel] = 1'b1;
        end
        if (now + 1 >= phase + DrainDelay
            && (now + 1 - phase - DrainDelay) % longint'(slot_cycles) == 0) begin
          drained_next[channel] = 1'b1;
        end
      end
    end
    boundary <= boundary_next;
    drained  <= drained_next;
  end

  // readout: reads and clears every word of the bank, then reports it
  typedef enum int {
    ReadoutIdle,
    ReadoutClear,
    ReadoutSettle
  } readout_state_e;

  readout_state_e readout_state;
  bank_id_t readout_bank;
  int unsigned readout_word;
  int unsigned jobs_done;

  assign readout_bank_bus.rd_en = (readout_state == ReadoutClear);
  assign readout_bank_bus.rd_bank = readout_bank;
  assign readout_bank_bus.rd_addr = bank_addr_t'(readout_word);
  assign readout_bank_bus.wr_en = (readout_state == ReadoutClear);
  assign readout_bank_bus.wr_bank = readout_bank;
  assign readout_bank_bus.wr_addr = bank_addr_t'(readout_word);
  assign readout_bank_bus.wr_data = '0;
  assign job_bus.job_ready = (readout_state == ReadoutIdle);

  always @(posedge clk) begin
    job_bus.done <= 1'b0;
    if (!rst_n) begin
      readout_state <= ReadoutIdle;
      readout_word <= 0;
      readout_bank <= '0;
      job_bus.done_bank <= '0;
    end else begin
      case (readout_state)
        ReadoutIdle: begin
          if (job_bus.job_valid) begin
            readout_state <= ReadoutClear;
            readout_bank  <= job_bus.job_bank;
            readout_word  <= 0;
          end
        end
        ReadoutClear: begin
          if (readout_word == BankWords - 1) begin
            readout_state <= ReadoutSettle;
          end else begin
            readout_word <= readout_word + 1;
          end
        end
        default: begin
          job_bus.done <= 1'b1;
          job_bus.done_bank <= readout_bank;
          jobs_done <= jobs_done + 1;
          readout_state <= ReadoutIdle;
        end
      endcase
    end
  end

  // power controller model: every request edge is answered after a random latency, at a point
  // between two clock edges, and the bank memory follows the acknowledge
  bit [NumBanks-1:0] answer_busy;
  logic [NumBanks-1:0] req_last;
  logic [NumBanks-1:0] ack_edge_1;
  logic [NumBanks-1:0] ack_edge_2;
  int unsigned ack_held[NumBanks];
  int unsigned answers;
  int unsigned answer_longest;

  task automatic answer(int bank, logic value);
    int unsigned latency;
    int unsigned offset;
    latency = $urandom_range(latency_max, latency_min);
    if (latency > answer_longest) answer_longest = latency;
    repeat (latency) @(posedge clk);
    offset = $urandom_range(8, 1);
    #(offset < 5 ? offset : offset + 1);
    if (value) begin
      sram_set_power(mem_id_t'(bank), bank_pwr_ret[bank] ? SramRetained : SramOff);
    end else begin
      sram_set_power(mem_id_t'(bank), SramOn);
    end
    bank_pwr_ack[bank] = value;
    ack_held[bank] = 0;
    answers++;
    answer_busy[bank] = 1'b0;
  endtask

  task automatic start_answer(int bank, logic value);
    answer_busy[bank] = 1'b1;
    fork
      answer(bank, value);
    join_none
  endtask

  // the request may change only once the block has seen the acknowledge equal to it, which
  // takes two edges of the synchronizer
  always @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (rst_n === 1'b1) begin
        if ($isunknown(bank_pwr_req[bank]) || $isunknown(bank_pwr_ret[bank])) begin
          fail($sformatf(
               "bank %0d: power request %b mode %b", bank, bank_pwr_req[bank], bank_pwr_ret[bank]));
        end else if (bank_pwr_req[bank] != req_last[bank]
            && (answer_busy[bank] || bank_pwr_ack[bank] != req_last[bank] || ack_held[bank] < 2))
        begin
          fail($sformatf(
               "bank %0d: power request %s before the acknowledge settled",
               bank,
               bank_pwr_req[bank] ? "rose" : "fell"
               ));
        end
        if (!answer_busy[bank] && bank_pwr_req[bank] != bank_pwr_ack[bank]) begin
          start_answer(bank, bank_pwr_req[bank]);
        end
      end
      if (ack_held[bank] < 2) ack_held[bank]++;
    end
    req_last   <= bank_pwr_req;
    ack_edge_2 <= ack_edge_1;
    ack_edge_1 <= bank_pwr_ack;
  end

  // a bank memory is closed while its request is high and until the block can have seen its
  // acknowledge fall
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        sram_close(
            mem_id_t'(bank),
            bank_pwr_req[bank] || bank_pwr_ack[bank] || ack_edge_1[bank] || ack_edge_2[bank]);
      end
    end
  end

  // completed tests of each bank, and the longest interval between two of them
  longint last_pass[NumBanks];
  int unsigned passes[NumBanks];
  longint interval_max;
  int interval_bank;
  int unsigned exchanges;
  int unsigned exchanges_untested;
  int unsigned both_under_test;
  int unsigned tests_total;

  // one spare: the faulty bank's failed tests and reports, and what follows its retirement
  longint retired_at;
  int unsigned failed_tests;
  int unsigned fail_reports;
  int unsigned retire_reports;
  int unsigned two_tests_after;

  // power gating: per bank the cycles as a spare (testing or ready), ready, and off or retained
  // while a spare, summed over the spare periods that ended in an exchange, and those of the
  // period in progress; gated spares owe a wake check before they enter service
  longint spare_cycles[NumBanks];
  longint ready_cycles[NumBanks];
  longint off_cycles[NumBanks];
  int unsigned spare_periods[NumBanks];
  longint period_spare[NumBanks];
  longint period_ready[NumBanks];
  longint period_off[NumBanks];
  bit check_owed[NumBanks];
  bank_role_e role_last[NumBanks];
  logic [NumBanks-1:0] req_seen;
  logic [NumSpares-1:0] engine_wake;
  int unsigned wake_checks;
  int unsigned armings;
  longint arming_last;
  longint arming_shortest;
  logic armed_last;
  logic chosen_last;
  longint pace_expected;

  logic [NumSpares-1:0] engine_done;
  logic [NumSpares-1:0] engine_pass;
  bank_id_t [NumSpares-1:0] engine_bank;
  logic [NumSpares-1:0] engine_report;
  logic [NumSpares-1:0] engine_start;
  logic [NumSpares-1:0] engine_busy;
  logic [NumSpares-1:0] engine_start_wake;
  mem_id_t [NumSpares-1:0] engine_report_mem;

  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_engine_view
    assign engine_done[engine] = test_bus[engine].done;
    assign engine_pass[engine] = test_bus[engine].pass;
    assign engine_bank[engine] = test_bus[engine].bank;
    assign engine_report[engine] = march_err_bus[engine].valid;
    assign engine_start[engine] = test_bus[engine].start;
    assign engine_busy[engine] = test_bus[engine].busy;
    assign engine_start_wake[engine] = test_bus[engine].wake;
    assign engine_report_mem[engine] = march_err_bus[engine].mem;
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "tb_rotation failed");
    end
  endfunction

  function automatic void clear_power_counts();
    for (int bank = 0; bank < NumBanks; bank++) begin
      spare_cycles[bank] = 0;
      ready_cycles[bank] = 0;
      off_cycles[bank] = 0;
      spare_periods[bank] = 0;
      period_spare[bank] = 0;
      period_ready[bank] = 0;
      period_off[bank] = 0;
    end
  endfunction

  function automatic bit in_service(bank_role_e role);
    return role == RoleAccum || role == RoleReadout;
  endfunction

  // power states at the pins, the time each spare spends off, and the wake checks owed
  function automatic void watch_power();
    while (power_errors.size() > 0) fail(power_errors.pop_front());
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_role_e role;
      bit spare;
      role  = role_bus.role[bank];
      spare = role == RoleTesting || role == RoleReady;
      if ((bank_pwr_req[bank] || bank_pwr_ack[bank]) && role != RoleReady && role != RoleRetired)
      begin
        fail($sformatf(
             "bank %0d: power request %b acknowledge %b while %s",
             bank,
             bank_pwr_req[bank],
             bank_pwr_ack[bank],
             role.name()
             ));
      end
      if (bank_pwr_req[bank] && !req_seen[bank] && role == RoleReady) begin
        check_owed[bank] = 1'b1;
        if (trace) $display("trace %0d: spare %0d gated", now, bank);
      end
      if (!bank_pwr_req[bank] && req_seen[bank] && trace) begin
        $display("trace %0d: bank %0d woken", now, bank);
      end
      if (in_service(role) && role_last[bank] == RoleReady) begin
        if (check_owed[bank])
          fail($sformatf("spare %0d entered service without a wake check", bank));
        if (sram_power(mem_id_t'(bank)) != SramOn) begin
          fail($sformatf("spare %0d entered service without power", bank));
        end
        if (period_spare[bank] > 0) begin
          spare_periods[bank]++;
          spare_cycles[bank] += period_spare[bank];
          ready_cycles[bank] += period_ready[bank];
          off_cycles[bank] += period_off[bank];
        end
        period_spare[bank] = 0;
        period_ready[bank] = 0;
        period_off[bank]   = 0;
      end
      if (first_boundary >= 0) begin
        if (spare) period_spare[bank]++;
        if (role == RoleReady) period_ready[bank]++;
        if (spare && bank_pwr_req[bank] && bank_pwr_ack[bank]) period_off[bank]++;
      end
      role_last[bank] = role;
      req_seen[bank]  = bank_pwr_req[bank];
    end

    // armings, no closer than the pace in force once the slot has been measured
    if (role_bus.armed_valid && !armed_last) begin
      if (arming_last >= 0) begin
        if (arming_shortest < 0 || now - arming_last < arming_shortest) begin
          arming_shortest = now - arming_last;
        end
        if (pace_expected > 0 && role_bus.slot_measured && now - arming_last < pace_expected) begin
          fail($sformatf(
               "armings %0d cycles apart, pace %0d cycles", now - arming_last, pace_expected));
        end
      end
      if (first_boundary >= 0) armings++;
      arming_last = now;
      if (trace) $display("trace %0d: bank %0d armed", now, role_bus.armed_bank);
    end
    if (trace && role_bus.chosen_valid && !chosen_last) begin
      $display("trace %0d: spare %0d chosen", now, role_bus.chosen_bank);
    end
    armed_last  = role_bus.armed_valid;
    chosen_last = role_bus.chosen_valid;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      watch_power();
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (engine_done[engine] && engine_wake[engine]) begin
          int bank;
          bank = int'(engine_bank[engine]);
          if (!engine_pass[engine]) begin
            fail($sformatf("wake check of bank %0d failed on engine %0d", bank, engine));
          end else begin
            wake_checks++;
            check_owed[bank] = 1'b0;
            if (trace) $display("trace %0d: bank %0d passed its wake check", now, bank);
          end
        end else if (engine_done[engine]) begin
          int bank;
          bank = int'(engine_bank[engine]);
          if (!engine_pass[engine] && bank == retire_bank && retired_at < 0) begin
            failed_tests++;
          end else if (!engine_pass[engine]) begin
            fail($sformatf("bank %0d failed its test on engine %0d without a fault", bank, engine));
          end else if (bank == retire_bank) begin
            fail($sformatf("faulty bank %0d passed its test on engine %0d", bank, engine));
          end else begin
            if (last_pass[bank] >= 0 && now - last_pass[bank] > interval_max) begin
              interval_max  = now - last_pass[bank];
              interval_bank = bank;
            end
            if (trace) begin
              $display("trace %0d slot %0.2f: bank %0d passed on engine %0d, test_seq %0d", now,
                       real'(now) / real'(slot_cycles), bank, engine, role_bus.tests_done + 1);
            end
            last_pass[bank] = now;
            passes[bank]++;
            tests_total++;
          end
        end
      end
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (engine_start[engine] && !engine_busy[engine]) begin
          engine_wake[engine] = engine_start_wake[engine];
        end
      end
      if (u_map.exchange) begin
        exchanges++;
        if (tests_total == 0 && failed_tests == 0) exchanges_untested++;
        if (trace) begin
          $display("trace %0d slot %0.2f: bank %0d (%s of channel %0d, test_seq %0d) exchanged",
                   now, real'(now) / real'(slot_cycles), role_bus.armed_bank,
                   role_bus.role[role_bus.armed_bank].name(), role_bus.owner[role_bus.armed_bank],
                   role_bus.test_seq[role_bus.armed_bank]);
        end
      end
      if ($countones(role_bus.under_test) == NumSpares) both_under_test++;
      if (map_err_bus.valid && map_err_bus.err_class == ErrRetire
          && int'(map_err_bus.mem) == retire_bank && retire_reports == 0) begin
        retire_reports++;
      end else if (map_err_bus.valid || repair_err_bus.valid) begin
        fail($sformatf(
             "unexpected report of class %0d",
             map_err_bus.valid ? map_err_bus.err_class : repair_err_bus.err_class
             ));
      end
      if (power_err_bus.valid) begin
        fail($sformatf(
             "power error of bank %0d, reason %0d", power_err_bus.mem, power_err_bus.syndrome));
      end
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (engine_report[engine] && int'(engine_report_mem[engine]) == retire_bank) begin
          fail_reports++;
        end else if (engine_report[engine]) begin
          fail($sformatf("march_fail on bank %0d", engine_report_mem[engine]));
        end
      end
      if (role_bus.no_spare) fail("rotation stopped");

      // the measurement with one spare starts afresh at the retirement
      if (retire_bank >= 0 && retired_at < 0 && role_bus.role[retire_bank] == RoleRetired) begin
        retired_at = now;
        interval_max = 0;
        interval_bank = -1;
        for (int bank = 0; bank < NumBanks; bank++) begin
          last_pass[bank] = -1;
          passes[bank] = 0;
        end
        clear_power_counts();
        if (trace) $display("trace %0d: bank %0d retired", now, retire_bank);
      end
      if (retired_at >= 0) begin
        if (role_bus.role[retire_bank] != RoleRetired) begin
          fail($sformatf("retired bank %0d left retirement", retire_bank));
        end
        if ($countones(role_bus.under_test) > 1) two_tests_after++;
      end
    end
  end

  function automatic int unsigned fewest_passes();
    int unsigned fewest;
    fewest = '1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank != retire_bank && passes[bank] < fewest) fewest = passes[bank];
    end
    return fewest;
  endfunction

  always @(posedge clk) now <= now + 1;

  function automatic string gating_text();
    if (!gate_spares && pace_register == 0) return "";
    return $sformatf(" with spares %s at pace %0d", gate_spares ? "gated" : "on", pace_register);
  endfunction

  // pace in force and time off of every spare
  function automatic void report_power();
    longint spare_total;
    longint off_total;
    real least;
    real most;
    int least_bank;
    int most_bank;
    longint pace_now;
    spare_total = 0;
    off_total = 0;
    least = 2.0;
    most = -1.0;
    least_bank = -1;
    most_bank = -1;
    $display(
        "rotation: pace register %0d, slot measured %0d cycles, pace in force %0d cycles (%0.2f slots)",
        pace_register, role_bus.slot_measured ? role_bus.slot_cycles : 0, role_bus.pace_cycles,
        real'(role_bus.pace_cycles) / real'(slot_cycles));
    if (armings > 1) begin
      $display("rotation: %0d armings, at least %0d cycles (%0.2f slots) apart", armings,
               arming_shortest, real'(arming_shortest) / real'(slot_cycles));
    end
    // the slot is measured from the second slot start of channel 0, since the channel counts as
    // disabled before its first boundary; until then the register alone sets the pace
    if (now > first_boundary + 2 * longint'(slot_cycles) + MeasureSlack
        && (!role_bus.slot_measured || role_bus.slot_cycles != slot_cycles)) begin
      fail($sformatf(
           "slot measured %0d (%0d cycles), expected %0d cycles",
           role_bus.slot_measured,
           role_bus.slot_cycles,
           slot_cycles
           ));
    end
    pace_now = longint'(pace_register) << PaceUnitShift;
    if (role_bus.slot_measured) pace_now = pace_expected;
    if (longint'(role_bus.pace_cycles) != pace_now) begin
      fail($sformatf("pace in force %0d, expected %0d", role_bus.pace_cycles, pace_now));
    end
    if (!gate_spares && !gate_retired) begin
      if (power_bus.gatings != 0) fail($sformatf("%0d gatings with gating off", power_bus.gatings));
      return;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      real fraction;
      if (spare_cycles[bank] == 0) continue;
      fraction = real'(off_cycles[bank]) / real'(spare_cycles[bank]);
      spare_total += spare_cycles[bank];
      off_total += off_cycles[bank];
      if (fraction < least) begin
        least = fraction;
        least_bank = bank;
      end
      if (fraction > most) begin
        most = fraction;
        most_bank = bank;
      end
      $display(
          "rotation: bank %0d spare %0d cycles (%0.2f slots) in %0d periods, ready %0d, off or retained %0d, %0.1f%% of its spare time",
          bank, spare_cycles[bank], real'(spare_cycles[bank]) / real'(slot_cycles),
          spare_periods[bank], ready_cycles[bank], off_cycles[bank], 100.0 * fraction);
    end
    if (spare_total > 0) begin
      $display(
          "rotation: spares off or retained %0.1f%% of the time of all spare periods that ended in an exchange, least %0.1f%% (bank %0d), most %0.1f%% (bank %0d)",
          100.0 * real'(off_total) / real'(spare_total), 100.0 * least, least_bank, 100.0 * most,
          most_bank);
    end
    $display(
        "rotation: %0d gatings, %0d wakes, %0d wake checks passed, %0d failed, %0d acknowledges, latency up to %0d cycles",
        power_bus.gatings, power_bus.wakes, wake_checks, role_bus.wake_fails, answers,
        answer_longest);
    if (gate_spares && pace_register != 0 && wake_checks == 0) fail("no spare gated and checked");
  endfunction

  initial begin
    real slots;
    bit over_target;
    longint open_max;
    int open_bank;
    errors = 0;
    now = 0;
    rst_n = 1'b0;
    first_boundary = -1;
    jobs_done = 0;
    interval_max = 0;
    interval_bank = -1;
    exchanges = 0;
    exchanges_untested = 0;
    assign_load = 1'b0;
    both_under_test = 0;
    tests_total = 0;
    retired_at = -1;
    failed_tests = 0;
    fail_reports = 0;
    retire_reports = 0;
    two_tests_after = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      last_pass[bank] = -1;
      passes[bank] = 0;
      check_owed[bank] = 1'b0;
      role_last[bank] = RoleTesting;
    end
    clear_power_counts();
    bank_pwr_ack = '0;
    req_seen = '0;
    engine_wake = '0;
    answers = 0;
    answer_longest = 0;
    wake_checks = 0;
    armings = 0;
    arming_last = -1;
    arming_shortest = -1;
    armed_last = 1'b0;
    chosen_last = 1'b0;
    if (!$value$plusargs("name=%s", test_name)) test_name = "tb_rotation";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("slot_cycles=%d", slot_cycles)) slot_cycles = 85_000;
    if (!$value$plusargs("tests=%d", tests_wanted)) tests_wanted = 2;
    if (!$value$plusargs("exchanges=%d", exchanges_wanted)) exchanges_wanted = 0;
    if (!$value$plusargs("retire_bank=%d", retire_bank)) retire_bank = -1;
    ready_spares = $test$plusargs("ready_spares");
    gate_spares  = $test$plusargs("gate_spares");
    gate_retired = $test$plusargs("gate_retired");
    if (!$value$plusargs("pace=%d", pace_register)) pace_register = 0;
    if (!$value$plusargs("power_timeout=%d", power_timeout)) power_timeout = PowerTimeoutReset;
    if (!$value$plusargs("ack_latency_min=%d", latency_min)) latency_min = 4;
    if (!$value$plusargs("ack_latency_max=%d", latency_max)) latency_max = 200;
    if (pace_register > PaceLimit) $fatal(1, "pace %0d beyond %0d", pace_register, PaceLimit);
    if (power_timeout < PowerTimeoutMin || power_timeout >= 2 ** PowerTimeoutWidth) begin
      $fatal(1, "power timeout %0d out of range", power_timeout);
    end
    if (latency_min < 1 || latency_min > latency_max
        || latency_max + AnswerSlack > power_timeout) begin
      $fatal(1, "acknowledge latency %0d to %0d cycles does not fit the %0d-cycle timeout",
             latency_min, latency_max, power_timeout);
    end
    // the pace in force once the slot is measured: the register in units of 1,024 cycles, held to
    // one slot
    pace_expected = longint'(pace_register) << PaceUnitShift;
    if (pace_expected > longint'(slot_cycles)) pace_expected = longint'(slot_cycles);
    cycle_limit = longint'(slot_cycles) * 200;
    if (retire_bank >= 0) cycle_limit = longint'(slot_cycles) * 400;
    if (exchanges_wanted != 0) cycle_limit = 800_000 + longint'(slot_cycles) * 4;

    // one more stuck word than the fail log holds, so the bank cannot be repaired
    @(posedge clk);
    if (retire_bank >= int'(NumBanks)) begin
      $fatal(1, "retire_bank %0d beyond the %0d banks", retire_bank, NumBanks);
    end
    if (retire_bank >= 0) begin
      for (int unsigned word = 0; word <= MaxFails; word++) begin
        sram_fault_t fault;
        fault = sram_fault(FaultStuckAt, word * 61, 7);
        fault.value = 1'b1;
        if (!sram_add_fault(mem_id_t'(retire_bank), fault)) begin
          $fatal(1, "fault refused by the memory model");
        end
      end
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    assign_load <= 1'b1;
    @(posedge clk);
    assign_load <= 1'b0;
    if (init_done) fail("init_done before the assignment was loaded");
    wait (init_done);
    @(posedge clk);
    first_boundary = now + 10;

    // a short run stops after a few exchanges, the measurement once every bank has its tests
    while (now < longint'(cycle_limit)) begin
      @(posedge clk);
      if (exchanges_wanted != 0 && exchanges >= exchanges_wanted && tests_total >= NumSpares) break;
      if (exchanges_wanted == 0 && fewest_passes() >= tests_wanted) break;
    end

    // a short run ends at an exchange, so the checks see the new spare in service for a while
    if (exchanges_wanted != 0) repeat (SettleCycles) @(posedge clk);

    // a bank whose next test is still outstanding counts with its open interval
    open_max  = 0;
    open_bank = -1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank != retire_bank && last_pass[bank] >= 0 && now - last_pass[bank] > open_max) begin
        open_max  = now - last_pass[bank];
        open_bank = bank;
      end
    end

    slots = real'(interval_max) / real'(slot_cycles);
    $display("rotation: slot %0d cycles, %0d cycles run, %0d exchanges, %0d tests, %0d readouts",
             slot_cycles, now, exchanges, tests_total, jobs_done);
    $display("rotation: both spares under test in %0d cycles, fewest tests of a bank %0d",
             both_under_test, fewest_passes());
    $display("rotation: %0d exchanges before the first test ended, spares loaded %s",
             exchanges_untested, ready_spares ? "ready" : "testing");
    $display(
        "rotation: longest interval between two tests of one bank %0d cycles, %0.2f slots (bank %0d)",
        interval_max, slots, interval_bank);
    $display("rotation: longest open interval at the end %0d cycles, %0.2f slots (bank %0d)",
             open_max, real'(open_max) / real'(slot_cycles), open_bank);
    if (retire_bank >= 0) begin
      $display("rotation: bank %0d retired at cycle %0d after %0d failed tests, %0d march_fail",
               retire_bank, retired_at, failed_tests, fail_reports);
      $display(
          "rotation: intervals counted from the retirement, two tests in flight after it in %0d cycles",
          two_tests_after);
      if (retired_at < 0) fail($sformatf("bank %0d was not retired", retire_bank));
      if (failed_tests != 1)
        fail($sformatf("%0d failed tests of bank %0d", failed_tests, retire_bank));
      if (fail_reports == 0) fail("no march_fail of the faulty bank");
      if (retire_reports != 1) fail($sformatf("%0d retire reports", retire_reports));
      if (two_tests_after != 0) fail("two tests in flight with one spare");
    end
    report_power();
    if (u_map.u_checker.failures + u_map.u_spare_checker.failures != 0) begin
      fail($sformatf(
           "%0d bank map assertions failed",
           u_map.u_checker.failures + u_map.u_spare_checker.failures
           ));
    end
    if (u_router.u_checker.failures != 0)
      fail($sformatf("%0d router assertions failed", u_router.u_checker.failures));

    // a pace longer than a test leaves one test in flight at a time
    if (pace_register == 0 && both_under_test == 0) fail("never two tests in flight");

    // ready spares go into service without a test of their own, testing spares only after one
    if (ready_spares && exchanges_untested != NumSpares) begin
      fail($sformatf(
           "%0d exchanges before the first test, expected %0d", exchanges_untested, NumSpares));
    end
    if (!ready_spares && exchanges_untested != 0) begin
      fail($sformatf("%0d exchanges before any test ended", exchanges_untested));
    end

    if (exchanges_wanted != 0) begin
      if (exchanges < exchanges_wanted)
        fail($sformatf("%0d exchanges, wanted %0d", exchanges, exchanges_wanted));
    end else begin
      if (fewest_passes() < tests_wanted) begin
        fail($sformatf("a bank completed %0d tests within %0d cycles", fewest_passes(), cycle_limit
             ));
      end
      over_target = interval_max > longint'(RotationTarget) * longint'(slot_cycles)
          || open_max > longint'(RotationTarget) * longint'(slot_cycles);
      if (retire_bank >= 0) begin
        // a miss with one spare is a figure, not a failure of the bench
        $display(
            "rotation period with one spare %0.2f slots at %0d-cycle slots%s: %s against %0d slots",
            slots, slot_cycles, gating_text(), over_target ? "MISS" : "MET", RotationTarget);
      end else if (over_target) begin
        $display("rotation period %0.2f slots at %0d-cycle slots%s: FAIL against %0d slots", slots,
                 slot_cycles, gating_text(), RotationTarget);
        fail("rotation period over the target");
      end else begin
        $display("rotation period %0.2f slots at %0d-cycle slots%s: PASS against %0d slots", slots,
                 slot_cycles, gating_text(), RotationTarget);
      end
    end

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "tb_rotation failed");
    end
  end

endmodule
