module pcs_bank_map_spare_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares,
    parameter int unsigned NumEngines = NumBanks - 2 * NumChannels,
    parameter int unsigned QueueCountWidth = $clog2(NumEngines + 1),
    parameter int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  init_done_i,
    input logic                                                  init_seen_q,
    input logic         [    NumChannels-1:0]                    live_q,
    input logic                                                  load,
    input bank_role_e   [       NumBanks-1:0]                    load_role,
    input channel_id_t  [       NumBanks-1:0]                    load_owner,
    input logic         [    NumChannels-1:0]                    load_live,
    input bank_id_t     [    NumChannels-1:0]                    load_accum_bank,
    input bank_id_t     [    NumChannels-1:0]                    load_readout_bank,
    input logic         [       NumBanks-1:0]                    suspect_q,
    input logic         [       NumBanks-1:0][ TestSeqWidth-1:0] test_seq_q,
    input logic                                                  no_spare_q,
    input logic         [       NumBanks-1:0]                    load_entered,
    input bank_role_e   [       NumBanks-1:0]                    role_q,
    input channel_id_t  [       NumBanks-1:0]                    owner_q,
    input logic         [       NumBanks-1:0]                    draining_q,
    input logic         [       NumBanks-1:0]                    queued_q,
    input logic         [       NumBanks-1:0]                    cleared_q,
    input logic         [    NumChannels-1:0]                    accum_valid_q,
    input bank_id_t     [    NumChannels-1:0]                    accum_bank_q,
    input bank_id_t     [    NumChannels-1:0]                    oldest_q,
    input logic         [    NumChannels-1:0]                    second_valid_q,
    input bank_id_t     [    NumChannels-1:0]                    second_q,
    input logic         [    NumChannels-1:0]                    next_valid_q,
    input bank_id_t     [    NumChannels-1:0]                    next_bank_q,
    input logic                                                  exchange,
    input logic                                                  armed_valid_q,
    input logic         [       NumBanks-1:0]                    armed_set_q,
    input logic         [     NumEngines-1:0]                    engine_pass,
    input logic         [       NumBanks-1:0]                    is_ready,
    input logic                                                  arm,
    input logic                                                  init_rise,
    input logic                                                  chosen_valid,
    input bank_id_t                                              chosen_bank,
    input logic         [       NumBanks-1:0]                    chosen_set,
    input logic         [       NumBanks-1:0]                    waking,
    input logic         [       NumBanks-1:0]                    wake_set,
    input logic         [       NumBanks-1:0]                    power_suspect_q,
    input logic         [ PaceCycleWidth-1:0]                    pace_cycles,
    input logic                                                  gate_spares,
    input logic                                                  gate_retired,
    input power_want_e  [       NumBanks-1:0]                    power_want,
    input power_state_e [       NumBanks-1:0]                    power_state,
    input logic         [       NumBanks-1:0]                    power_on,
    input logic         [       NumBanks-1:0]                    power_fault,
    input logic         [     NumEngines-1:0]                    held,
    input bank_id_t     [     NumEngines-1:0]                    held_bank,
    input bank_id_t     [     NumEngines-1:0]                    test_queue,
    input logic         [QueueCountWidth-1:0]                    test_count,
    input logic         [     NumEngines-1:0]                    test_start,
    input logic         [     NumEngines-1:0]                    test_busy,
    input logic         [     NumEngines-1:0]                    test_done,
    input logic         [     NumEngines-1:0]                    test_pass,
    input logic         [     NumEngines-1:0]                    verdict_wait,
    input logic         [     NumEngines-1:0]                    retest_wait,
    input logic         [     NumEngines-1:0][EngineIdWidth-1:0] fail_order,
    input logic         [QueueCountWidth-1:0]                    fail_count,
    input logic                                                  alloc_busy,
    input logic         [  EngineIdWidth-1:0]                    alloc_engine,
    input logic                                                  repair_take_i,
    input logic         [  EngineIdWidth-1:0]                    repair_take_engine_i,
    input bank_id_t                                              repair_take_bank_i,
    input logic                                                  repair_verdict_i,
    input bank_id_t                                              repair_bank_i,
    input logic         [       NumBanks-1:0]                    under_test,
    input logic         [       NumBanks-1:0][EngineIdWidth-1:0] test_engine
);

  localparam int unsigned SpareBanks = NumEngines;

  function automatic logic bank_bit(logic [NumBanks-1:0] set, bank_id_t bank);
    logic value;
    value = 1'b0;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      if (bank == bank_id_t'(index)) begin
        value = set[index];
      end
    end
    return value;
  endfunction

  function automatic bank_role_e bank_role(bank_role_e [NumBanks-1:0] roles, bank_id_t bank);
    bank_role_e value;
    value = RoleRetired;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      if (bank == bank_id_t'(index)) begin
        value = roles[index];
      end
    end
    return value;
  endfunction

  function automatic channel_id_t bank_owner(channel_id_t [NumBanks-1:0] owners, bank_id_t bank);
    channel_id_t value;
    value = '0;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      if (bank == bank_id_t'(index)) begin
        value = owners[index];
      end
    end
    return value;
  endfunction

  // failures are counted so that a testbench can report them
  int unsigned failures = 0;

  function automatic void flag(string message);
    failures++;
    $error("%s", message);
  endfunction

  // test handshake, per engine
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assert property (@(posedge clk_i) disable iff (!rst_ni) test_start[engine] |-> $past(
        !test_busy[engine]
    ) && held[engine])
    else flag($sformatf("test started while march engine %0d was busy", engine));

    assert property (@(posedge clk_i) disable iff (!rst_ni) held[engine] |-> bank_role(
        role_q, held_bank[engine]
    ) == RoleTesting)
    else
      flag($sformatf("bank %0d held by engine %0d is not in testing", held_bank[engine], engine));

    assert property (@(posedge clk_i) disable iff (!rst_ni) test_done[engine] |-> held[engine])
    else flag($sformatf("engine %0d done without a test", engine));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (verdict_wait[engine] || retest_wait[engine]) |-> held[engine]
        && !(verdict_wait[engine] && retest_wait[engine]))
    else flag($sformatf("engine %0d waits for a verdict or retest without a bank", engine));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        test_done[engine] |-> !verdict_wait[engine] && !retest_wait[engine])
    else flag($sformatf("engine %0d done while its failed test waits", engine));

    // an engine whose failed test waits starts nothing
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        verdict_wait[engine] |-> !test_start[engine] && !test_busy[engine] || $past(
        test_done[engine]
    ))
    else flag($sformatf("engine %0d busy while its failed test waits", engine));

    // a counted pass is the passing end of a test on a bank without a power error
    assert property (@(posedge clk_i) disable iff (!rst_ni) engine_pass[engine] |->
        test_done[engine] && test_pass[engine] && held[engine] && !bank_bit(
        power_fault, held_bank[engine]
    ))
    else flag($sformatf("engine %0d pass counted without a passing test", engine));

    // the role view names the bank and its engine
    assert property (@(posedge clk_i) disable iff (!rst_ni) held[engine] |-> bank_bit(
        under_test, held_bank[engine]
    ) && test_engine[held_bank[engine]] == EngineIdWidth'(engine))
    else
      flag($sformatf("role view misses bank %0d under test on engine %0d", held_bank[engine], engine
           ));

    // exclusive ownership: no bank held by two engines
    for (genvar other = engine + 1; other < NumEngines; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          held[engine] && held[other] |-> held_bank[engine] != held_bank[other])
      else
        flag($sformatf("bank %0d held by engines %0d and %0d", held_bank[engine], engine, other));
    end
  end

  // under test means held by an engine, and held banks are testing, so none is in service
  int unsigned held_count;
  int unsigned testing_count;

  always_comb begin
    held_count = 0;
    testing_count = 0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      held_count += held[engine] ? 1 : 0;
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      testing_count += (role_q[bank] == RoleTesting) ? 1 : 0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(under_test) == held_count)
  else
    flag($sformatf("%0d banks under test, %0d held by engines", $countones(under_test), held_count
         ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      testing_count == 32'(test_count) + held_count)
  else
    flag($sformatf(
         "%0d banks in testing, %0d queued and %0d held", testing_count, test_count, held_count));

  // the test queue holds testing banks only, none of them under test
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(test_count) <= SpareBanks)
  else flag($sformatf("test queue holds %0d banks", test_count));

  for (genvar index = 0; index < SpareBanks; index++) begin : g_queue
    assert property (@(posedge clk_i) disable iff (!rst_ni) index < 32'(test_count) |-> bank_role(
        role_q, test_queue[index]
    ) == RoleTesting && !bank_bit(
        under_test, test_queue[index]
    ))
    else flag($sformatf("queued bank %0d is not waiting in testing", test_queue[index]));
  end

  // role assignment: one load before init_done, a table that follows from it
  logic loaded_q;
  logic load_before_q;
  bank_role_e [NumBanks-1:0] load_role_q;
  channel_id_t [NumBanks-1:0] load_owner_q;
  logic [NumChannels-1:0] load_live_q;
  bank_id_t [NumChannels-1:0] load_accum_q;
  bank_id_t [NumChannels-1:0] load_readout_q;
  logic load_is_reset_q;
  int unsigned load_testing_count_q;
  logic load_spare_q;
  logic load_reset_state;

  logic [NumBanks-1:0] load_testing;
  logic [NumBanks-1:0] load_ready;
  logic [NumBanks-1:0] load_cleared;
  int unsigned load_service_count;
  int unsigned load_testing_count;
  int unsigned load_live_count;
  logic load_banks_match;
  logic load_is_reset;
  bank_id_t [SpareBanks-1:0] load_queue;
  logic load_queue_match;

  always_comb begin
    load_testing = '0;
    load_ready = '0;
    load_service_count = 0;
    load_testing_count = 0;
    load_is_reset = 1'b1;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      load_testing[bank] = load_role[bank] == RoleTesting;
      load_ready[bank]   = load_role[bank] == RoleReady;
      if (load_role[bank] == RoleAccum || load_role[bank] == RoleReadout) begin
        load_service_count++;
      end
      if (load_testing[bank]) begin
        load_testing_count++;
      end
      if (bank < 2 * NumChannels) begin
        load_is_reset &= load_role[bank] == ((bank % 2 == 0) ? RoleAccum : RoleReadout)
            && load_owner[bank] == channel_id_t'(bank / 2);
      end else begin
        load_is_reset &= load_role[bank] == RoleTesting && load_owner[bank] == '0;
      end
    end
    load_live_count  = $countones(load_live);
    load_banks_match = 1'b1;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      if (load_live[channel]) begin
        load_banks_match &= bank_role(load_role, load_accum_bank[channel]) == RoleAccum;
        load_banks_match &= bank_owner(
            load_owner, load_accum_bank[channel]
        ) == channel_id_t'(channel);
        load_banks_match &= bank_role(load_role, load_readout_bank[channel]) == RoleReadout;
        load_banks_match &= bank_owner(
            load_owner, load_readout_bank[channel]
        ) == channel_id_t'(channel);
      end
      load_is_reset &= load_live[channel] && load_accum_bank[channel] == bank_id_t'(2 * channel)
          && load_readout_bank[channel] == bank_id_t'(2 * channel + 1);
    end
  end

  // the loaded queue, the testing banks in bank order, computed from the registered copy
  always_comb begin
    int unsigned count;
    count = 0;
    load_queue = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (load_role_q[bank] == RoleTesting && count < SpareBanks) begin
        load_queue[count] = bank_id_t'(bank);
        count++;
      end
    end
    load_queue_match = 1'b1;
    for (int unsigned index = 0; index < SpareBanks; index++) begin
      if (index < 32'(test_count)) begin
        load_queue_match &= test_queue[index] == load_queue[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
      load_before_q <= 1'b0;
      load_is_reset_q <= 1'b0;
    end else begin
      loaded_q <= loaded_q || load;
      load_before_q <= load;
      load_is_reset_q <= load && load_is_reset;
    end
    if (load) begin
      load_role_q <= load_role;
      load_owner_q <= load_owner;
      load_live_q <= load_live;
      load_accum_q <= load_accum_bank;
      load_readout_q <= load_readout_bank;
      load_testing_count_q <= load_testing_count;
      load_spare_q <= (load_testing | load_ready) != '0;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      load_cleared[bank] = load_role_q[bank] == RoleReady || (init_seen_q
          && (load_role_q[bank] == RoleAccum || load_role_q[bank] == RoleReadout));
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !init_done_i && !init_seen_q)
  else flag($sformatf("role assignment loaded after init_done"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !loaded_q)
  else flag($sformatf("role assignment loaded twice"));

  // the assignment gives each live channel its own accumulate and readout bank, and no more
  // testing banks than the queue holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> load_banks_match && load_service_count == 2 * load_live_count
      && load_testing_count <= SpareBanks)
  else flag($sformatf("role assignment inconsistent"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_before_q |-> role_q == load_role_q && owner_q == load_owner_q && live_q == load_live_q
      && draining_q == '0 && queued_q == '0 && cleared_q == load_cleared && suspect_q == '0
      && test_seq_q == '0 && second_valid_q == '0 && next_valid_q == load_live_q
      && held == '0 && no_spare_q == !load_spare_q)
  else flag($sformatf("role table differs from the loaded assignment"));

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_load_channel
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_before_q && load_live_q[channel] |-> accum_valid_q[channel]
        && accum_bank_q[channel] == load_accum_q[channel]
        && oldest_q[channel] == load_readout_q[channel]
        && next_bank_q[channel] == load_accum_q[channel])
    else flag($sformatf("channel %0d banks differ from the loaded assignment", channel));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_before_q |-> 32'(test_count) == load_testing_count_q && load_queue_match)
  else flag($sformatf("test queue differs from the testing banks of the assignment"));

  // a load of the reset assignment leaves the reset state
  always_comb begin
    load_reset_state = 1'b1;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      load_reset_state &= accum_bank_q[channel] == bank_id_t'(2 * channel)
          && oldest_q[channel] == bank_id_t'(2 * channel + 1)
          && next_bank_q[channel] == bank_id_t'(2 * channel) && second_q[channel] == '0;
    end
    for (int unsigned index = 0; index < SpareBanks; index++) begin
      load_reset_state &= test_queue[index] == bank_id_t'(2 * NumChannels + index);
    end
    load_reset_state &= live_q == '1 && accum_valid_q == '1 && second_valid_q == '0
        && next_valid_q == '1 && cleared_q == '0 && 32'(test_count) == SpareBanks
        && !no_spare_q && !armed_valid_q;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && load_is_reset |-> load_entered == '0)
  else flag($sformatf("load of the reset assignment marked banks as new in service"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_is_reset_q |-> load_reset_state)
  else flag($sformatf("load of the reset assignment left a state other than the reset state"));

  // failed tests: each waits once in the order, the allocator has one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fail_count) <= NumEngines)
  else flag($sformatf("failure order holds %0d tests", fail_count));

  for (genvar index = 0; index < NumEngines; index++) begin : g_order
    assert property (@(posedge clk_i) disable iff (!rst_ni) index < 32'(fail_count) |->
        verdict_wait[fail_order[index]] && !(alloc_busy && alloc_engine == fail_order[index]))
    else
      flag($sformatf("failure order names engine %0d without a waiting test", fail_order[index]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_busy |-> verdict_wait[alloc_engine])
  else flag($sformatf("allocator busy with engine %0d that has no failed test", alloc_engine));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      repair_take_i |-> repair_take_bank_i == held_bank[repair_take_engine_i]
      && verdict_wait[repair_take_engine_i])
  else
    flag($sformatf(
         "allocator given bank %0d of engine %0d, which has no failed test",
         repair_take_bank_i,
         repair_take_engine_i
         ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      repair_verdict_i && alloc_busy |-> repair_bank_i == held_bank[alloc_engine])
  else
    flag($sformatf(
         "verdict for bank %0d while bank %0d waits", repair_bank_i, held_bank[alloc_engine]));

  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_take_i |=> !repair_take_i)
  else flag($sformatf("allocator given two failed tests back to back"));

  // the allocator takes failed tests in the order in which they ended, engine 0 first
  logic [NumEngines-1:0] failed_open_q;
  logic [NumEngines-1:0][31:0] failed_at_q;
  logic [31:0] test_cycle_q;

  logic take_out_of_order;

  always_comb begin
    take_out_of_order = 1'b0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned other = 0; other < NumEngines; other++) begin
        if (repair_take_i && repair_take_engine_i == EngineIdWidth'(engine) && other != engine
            && failed_open_q[other] && (failed_at_q[other] < failed_at_q[engine]
            || (failed_at_q[other] == failed_at_q[engine] && other < engine))) begin
          take_out_of_order = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_out_of_order)
  else
    flag($sformatf("failed test of engine %0d taken ahead of an older one", repair_take_engine_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed_open_q <= '0;
      test_cycle_q  <= '0;
    end else begin
      test_cycle_q <= test_cycle_q + 1;
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (repair_take_i && repair_take_engine_i == EngineIdWidth'(engine)) begin
          failed_open_q[engine] <= 1'b0;
        end
        if (test_done[engine] && !test_pass[engine] && held[engine] && !bank_bit(
                power_fault, held_bank[engine]
            )) begin
          failed_open_q[engine] <= 1'b1;
          failed_at_q[engine]   <= test_cycle_q;
        end
      end
    end
  end

  // power gating: the pace timer, counted here apart from the design, from the last arming or the
  // end of boot
  logic [PaceCycleWidth-1:0] since_arm_q;
  logic pace_running;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_arm_q <= '0;
    end else if (arm || init_rise) begin
      since_arm_q <= PaceCycleWidth'(1);
    end else if (init_seen_q && since_arm_q != '1) begin
      since_arm_q <= since_arm_q + 1'b1;
    end
  end

  assign pace_running = pace_cycles != '0 && since_arm_q < pace_cycles;

  // arming before the pace has expired only for a suspect bank
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm && pace_running |=> (|(armed_set_q
      & $past(
      suspect_q | power_suspect_q
  ))))
  else flag($sformatf("bank armed before the pace expired, and not suspect"));

  // the spare chosen for the armed exchange is ready or under its wake check
  assert property (@(posedge clk_i) disable iff (!rst_ni) chosen_valid |-> armed_valid_q && $onehot(
      chosen_set
  ) && bank_bit(
      chosen_set, chosen_bank
  ) && (|(chosen_set & (is_ready | waking))))
  else flag($sformatf("chosen spare %0d is not a ready or waking spare of an arming", chosen_bank));

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_power
    // the chosen spare is never gated, and the exchange takes it ready, on and asked to be on
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chosen_set[bank] |-> power_want[bank] == WantOn)
    else flag($sformatf("chosen spare %0d asked to power down", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni) exchange && chosen_set[bank] |->
        role_q[bank] == RoleReady && power_state[bank] == PowerOn && power_on[bank]
        && !power_fault[bank] && power_want[bank] == WantOn)
    else flag($sformatf("spare %0d exchanged while not ready and on", bank));

    // what the rotation asks follows the role: retention for a ready spare while gating is in
    // force, newly only while the pace runs and no arming waits for a choice, power-off for a
    // retired bank, and on for a bank with a power error
    assert property (@(posedge clk_i) disable iff (!rst_ni) power_want[bank] == WantRetain |->
        $past(
        role_q[bank] == RoleReady && gate_spares && !power_fault[bank]
    ))
    else flag($sformatf("bank %0d retained outside the rules", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni) power_want[bank] == WantRetain && $past(
        power_want[bank]
    ) != WantRetain |-> $past(
        pace_running && !arm && !(armed_valid_q && !chosen_valid)
    ))
    else flag($sformatf("spare %0d gated while the pace was not running or a choice waited", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni) power_want[bank] == WantOff |-> $past(
        load || (role_q[bank] == RoleRetired && gate_retired && !power_fault[bank])
    ))
    else flag($sformatf("bank %0d switched off outside the rules", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        power_want[bank] != WantOn |=> power_want[bank] == WantOn || $stable(
        power_want[bank]
    ))
    else flag($sformatf("bank %0d request changed between retention and power-off", bank));

    // a bank in service is never asked to power down, so its request stays low from the cycle
    // of its exchange on
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        role_q[bank] == RoleAccum || role_q[bank] == RoleReadout |-> power_want[bank] == WantOn)
    else flag($sformatf("bank %0d in service asked to power down", bank));

    // a bank with a power error never returns to ready
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        power_fault[bank] && role_q[bank] != RoleReady |=> role_q[bank] != RoleReady)
    else flag($sformatf("bank %0d ready again after a power error", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        power_fault[bank] && role_q[bank] == RoleReady |=> role_q[bank] == RoleRetired)
    else flag($sformatf("ready bank %0d not retired at its power error", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        exchange && armed_set_q[bank] && power_fault[bank] |=> role_q[bank] == RoleRetired)
    else flag($sformatf("bank %0d left service after a power error but was not retired", bank));

    // wake checks: a ready spare that is on goes to testing, and stays waking until its check ends
    assert property (@(posedge clk_i) disable iff (!rst_ni) wake_set[bank] |->
        role_q[bank] == RoleReady && power_on[bank] && power_want[bank] == WantOn)
    else flag($sformatf("wake check of bank %0d started while it was not a ready spare on", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waking[bank] |-> role_q[bank] == RoleTesting)
    else flag($sformatf("waking bank %0d not in testing", bank));
  end

endmodule

bind pcs_bank_map pcs_bank_map_spare_checker #(
    .NumChannels(NumChannels),
    .NumBanks   (NumBanks)
) u_spare_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done_i),
    .init_seen_q         (init_seen_q),
    .live_q              (live_q),
    .load                (load),
    .load_role           (assignment.role),
    .load_owner          (assignment.owner),
    .load_live           (assignment.live),
    .load_accum_bank     (assignment.accum_bank),
    .load_readout_bank   (assignment.readout_bank),
    .suspect_q           (suspect_q),
    .test_seq_q          (test_seq_q),
    .no_spare_q          (no_spare_q),
    .load_entered        (load_entered),
    .role_q              (role_q),
    .owner_q             (owner_q),
    .draining_q          (draining_q),
    .queued_q            (queued_q),
    .cleared_q           (cleared_q),
    .accum_valid_q       (accum_valid_q),
    .accum_bank_q        (accum_bank_q),
    .oldest_q            (oldest_q),
    .second_valid_q      (second_valid_q),
    .second_q            (second_q),
    .next_valid_q        (next_valid_q),
    .next_bank_q         (next_bank_q),
    .exchange            (exchange),
    .armed_valid_q       (armed_valid_q),
    .armed_set_q         (armed_set_q),
    .engine_pass         (engine_pass),
    .is_ready            (is_ready),
    .arm                 (arm),
    .init_rise           (init_rise),
    .chosen_valid        (chosen_valid),
    .chosen_bank         (spare_bank),
    .chosen_set          (spare_set),
    .waking              (waking),
    .wake_set            (wake_set),
    .power_suspect_q     (power_suspect_q),
    .pace_cycles         (pace_cycles),
    .gate_spares         (cfg.gate_spares),
    .gate_retired        (cfg.gate_retired),
    .power_want          (power.want),
    .power_state         (power.state),
    .power_on            (power.on),
    .power_fault         (power.fault),
    .held                (held),
    .held_bank           (held_bank),
    .test_queue          (test_queue),
    .test_count          (test_count),
    .test_start          (test_start),
    .test_busy           (test_busy),
    .test_done           (test_done),
    .test_pass           (test_pass),
    .verdict_wait        (verdict_wait),
    .retest_wait         (retest_wait),
    .fail_order          (fail_order),
    .fail_count          (fail_count),
    .alloc_busy          (alloc_busy),
    .alloc_engine        (alloc_engine),
    .repair_take_i       (repair.take),
    .repair_take_engine_i(repair.take_engine),
    .repair_take_bank_i  (repair.take_bank),
    .repair_verdict_i    (repair.verdict),
    .repair_bank_i       (repair.bank),
    .under_test          (under_test),
    .test_engine         (test_engine)
);
