module pcs_bank_map_power
  import pcs_pkg::*;
#(
    parameter  int unsigned NumChannels      = 16,
    parameter  int unsigned NumBanks         = 2 * NumChannels + pcs_pkg::NumSpares,
    localparam int unsigned NumEngines       = NumBanks - 2 * NumChannels,
    localparam int unsigned EngineCountWidth = $clog2(NumEngines + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  init_rise_i,
    input  logic                                                  init_seen_i,
    input  logic                                                  rotation_i,
    input  logic                                                  gate_spares_i,
    input  logic                                                  gate_retired_i,
    input  logic         [       PaceWidth-1:0]                   pace_i,
    input  logic         [     NumChannels-1:0]                   boundary_i,
    input  logic         [     NumChannels-1:0]                   enable_i,
    input  bank_role_e   [        NumBanks-1:0]                   role_i,
    input  logic         [        NumBanks-1:0]                   suspect_i,
    input  logic         [        NumBanks-1:0][TestSeqWidth-1:0] test_seq_i,
    input  logic         [    TestSeqWidth-1:0]                   tests_done_i,
    input  logic         [        NumBanks-1:0]                   entered_i,
    input  logic                                                  load_i,
    input  bank_role_e   [        NumBanks-1:0]                   load_role_i,
    input  logic                                                  exchange_i,
    input  logic                                                  enter_busy_i,
    input  logic         [        NumBanks-1:0]                   retire_i,
    input  logic         [        NumBanks-1:0]                   wake_fail_i,
    input  logic         [EngineCountWidth-1:0]                   wake_fail_count_i,
    input  logic         [        NumBanks-1:0]                   wake_end_i,
    output power_want_e  [        NumBanks-1:0]                   want_o,
    input  power_state_e [        NumBanks-1:0]                   state_i,
    input  logic         [        NumBanks-1:0]                   on_i,
    input  logic         [        NumBanks-1:0]                   fault_i,
    output logic                                                  arm_o,
    output logic                                                  armed_valid_o,
    output bank_id_t                                              armed_bank_o,
    output logic         [        NumBanks-1:0]                   armed_set_o,
    output logic         [  PaceCycleWidth-1:0]                   pace_cycles_o,
    output logic                                                  slot_measured_o,
    output logic         [  PaceCycleWidth-1:0]                   slot_cycles_o,
    output logic                                                  chosen_valid_o,
    output bank_id_t                                              chosen_bank_o,
    output logic         [        NumBanks-1:0]                   chosen_set_o,
    output logic                                                  spare_ok_o,
    output logic                                                  wake_o,
    output bank_id_t                                              wake_bank_o,
    output logic         [        NumBanks-1:0]                   wake_set_o,
    output logic         [        NumBanks-1:0]                   waking_o,
    output logic         [        NumBanks-1:0]                   power_suspect_o,
    output logic         [        NumBanks-1:0]                   ready_retire_o,
    output logic         [                31:0]                   wake_fails_o
);

  localparam int unsigned RunWidth = $clog2(PowerSettle + 1);
  localparam int unsigned EntryWindow = 4;
  localparam int unsigned WakeFailWidth = 32;

  typedef logic [NumBanks-1:0] bank_set_t;
  typedef logic [PaceCycleWidth-1:0] cycles_t;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [TestSeqWidth-1:0] test_seq_t;

  function automatic bank_set_t bank_bit(bank_id_t bank);
    bank_set_t set;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      set[index] = (bank == bank_id_t'(index));
    end
    return set;
  endfunction

  bank_set_t is_ready;
  bank_set_t is_retired;
  bank_set_t in_service;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      is_ready[bank]   = role_i[bank] == RoleReady;
      is_retired[bank] = role_i[bank] == RoleRetired;
      in_service[bank] = role_i[bank] == RoleAccum || role_i[bank] == RoleReadout;
    end
  end

  // slot length, measured on the lowest channel whose current slot is enabled
  logic [NumChannels-1:0] lowest;
  logic [NumChannels-1:0] lowest_q;
  logic lowest_start;
  logic lowest_changed;
  logic measuring_q;
  cycles_t count_q;
  logic slot_measured_q;
  cycles_t slot_cycles_q;

  assign lowest = enable_i & (~enable_i + 1'b1);
  assign lowest_start = |(boundary_i & lowest);
  assign lowest_changed = lowest != lowest_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lowest_q <= '0;
      measuring_q <= 1'b0;
      count_q <= '0;
      slot_measured_q <= 1'b0;
      slot_cycles_q <= '0;
    end else begin
      lowest_q <= lowest;
      if (lowest_start) begin
        count_q <= cycles_t'(1);
      end else if (count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
      if (lowest_changed) begin
        measuring_q <= lowest_start;
      end else if (lowest_start) begin
        measuring_q <= 1'b1;
        if (measuring_q) begin
          slot_measured_q <= 1'b1;
          slot_cycles_q   <= count_q;
        end
      end
    end
  end

  // pace in force, and the cycles since the last arming or the end of boot. The pace passes a
  // stage before it is in force, so that the expiry of the next cycle is registered from it and
  // the arming sees a flag instead of a comparison.
  logic arm;
  cycles_t pace_cycles;
  cycles_t pace_next;
  cycles_t pace_next_q;
  cycles_t pace_less_q;
  cycles_t pace_q;
  cycles_t timer_q;
  logic pace_expired_q;
  logic pace_running;

  assign pace_cycles  = {pace_i, PaceUnitShift'(0)};
  assign pace_running = (pace_q != '0) && !pace_expired_q;

  always_comb begin
    if (pace_i == '0) begin
      pace_next = '0;
    end else if (slot_measured_q && slot_cycles_q < pace_cycles) begin
      pace_next = slot_cycles_q;
    end else begin
      pace_next = pace_cycles;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pace_next_q <= '0;
      pace_less_q <= '1;
      pace_q <= '0;
      timer_q <= '0;
      pace_expired_q <= 1'b1;
    end else begin
      pace_next_q <= pace_next;
      pace_less_q <= pace_next - 1'b1;
      pace_q <= pace_next_q;
      if (init_rise_i || arm) begin
        timer_q <= cycles_t'(1);
      end else if (init_seen_i && timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
      if (pace_next_q == '0) begin
        pace_expired_q <= 1'b1;
      end else if (init_rise_i || arm) begin
        pace_expired_q <= pace_next_q == cycles_t'(1);
      end else if (!init_seen_i) begin
        pace_expired_q <= timer_q >= pace_next_q;
      end else begin
        pace_expired_q <= timer_q >= pace_less_q;
      end
    end
  end

  // arming: the age counts modulo the test counter, so the oldest test still wins after
  // tests_done wraps. The search sees roles and ages four cycles late, so its bank is checked
  // against the current roles, and a bank exchanged in during the last four cycles is skipped.
  test_seq_t [NumBanks-1:0] age;
  bank_set_t power_suspect_q;
  logic search_found;
  bank_id_t search_bank;
  bank_set_t search_set;
  bank_set_t [EntryWindow-1:0] entered_q;
  bank_set_t entered_recently;
  logic spare_any;
  logic urgent;
  logic disarm;
  logic armed_valid_q;
  bank_id_t armed_bank_q;
  bank_set_t armed_set_q;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      age[bank] = tests_done_i - test_seq_i[bank];
    end
  end

  pcs_bank_map_search #(
      .NumBanks(NumBanks)
  ) u_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (in_service),
      .urgent_i(suspect_i | power_suspect_q),
      .age_i   (age),
      .found_o (search_found),
      .bank_o  (search_bank)
  );

  assign search_set = bank_bit(search_bank);

  always_comb begin
    entered_recently = '0;
    for (int unsigned stage = 0; stage < EntryWindow; stage++) begin
      entered_recently |= entered_q[stage];
    end
  end

  // arming: a suspect bank at once, any other once the pace has expired
  assign spare_any = |(is_ready & ~fault_i);
  assign urgent = |(search_set & (suspect_i | power_suspect_q));
  assign disarm = armed_valid_q && (exchange_i || !rotation_i);
  assign arm = !armed_valid_q && rotation_i && spare_any && search_found
      && (|(search_set & in_service & ~entered_recently)) && (pace_expired_q || urgent);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else begin
      entered_q <= {entered_q[EntryWindow-2:0], entered_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_valid_q <= 1'b0;
      armed_bank_q  <= '0;
      armed_set_q   <= '0;
    end else if (arm) begin
      armed_valid_q <= 1'b1;
      armed_bank_q  <= search_bank;
      armed_set_q   <= search_set;
    end else if (disarm) begin
      armed_valid_q <= 1'b0;
      armed_set_q   <= '0;
    end
  end

  // cycles in the current role, saturating
  bank_role_e [NumBanks-1:0] role_last_q;
  run_t [NumBanks-1:0] run_q;
  power_want_e [NumBanks-1:0] want_q;
  power_want_e [NumBanks-1:0] want_d;
  bank_set_t settled;
  bank_set_t want_on;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      settled[bank] = role_i[bank] == role_last_q[bank] && run_q[bank] >= run_t'(PowerSettle);
      want_on[bank] = want_q[bank] == WantOn;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      role_last_q <= '0;
      run_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        role_last_q[bank] <= load_i ? load_role_i[bank] : role_i[bank];
        if (load_i) begin
          run_q[bank] <= run_t'(PowerSettle);
        end else if (role_i[bank] != role_last_q[bank]) begin
          run_q[bank] <= run_t'(1);
        end else if (run_q[bank] < run_t'(PowerSettle)) begin
          run_q[bank] <= run_q[bank] + 1'b1;
        end
      end
    end
  end

  // spare choice: the ready spare without a power error whose test passed first, from a search
  // that sees the table four cycles late, so the found bank is checked against the current roles
  logic spare_found;
  bank_id_t spare_bank;
  bank_set_t spare_set;
  logic spare_valid;
  logic choose;
  logic drop;
  logic chosen_valid_q;
  bank_id_t chosen_bank_q;
  bank_set_t chosen_set_q;

  pcs_bank_map_search #(
      .NumBanks(NumBanks)
  ) u_spare_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (is_ready & ~fault_i),
      .urgent_i('0),
      .age_i   (age),
      .found_o (spare_found),
      .bank_o  (spare_bank)
  );

  assign spare_set = bank_bit(spare_bank);
  assign spare_valid = spare_found && (|(spare_set & is_ready & ~fault_i));
  assign choose = (arm || armed_valid_q) && rotation_i && !chosen_valid_q && spare_valid;
  assign drop = chosen_valid_q && (exchange_i || !rotation_i
      || (|(chosen_set_q & (fault_i | wake_fail_i))));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chosen_valid_q <= 1'b0;
      chosen_bank_q  <= '0;
      chosen_set_q   <= '0;
    end else if (choose) begin
      chosen_valid_q <= 1'b1;
      chosen_bank_q  <= spare_bank;
      chosen_set_q   <= spare_set;
    end else if (drop || load_i) begin
      chosen_valid_q <= 1'b0;
      chosen_set_q   <= '0;
    end
  end

  // spare fit for the exchange. On is low from the cycle in which a request rises, and gated
  // records that one rose, so the spare needs its wake check first.
  bank_set_t gated_q;
  logic spare_ok;

  assign spare_ok = |(chosen_set_q & is_ready & on_i & ~fault_i & ~gated_q);

  // wake checks. One bank enters testing per cycle, picked a cycle ahead, and none in a cycle
  // in which an exchange fills the test queue.
  bank_set_t wake_due;
  bank_set_t wake_pick;
  bank_id_t wake_pick_bank;
  logic wake_pick_valid_q;
  bank_id_t wake_pick_bank_q;
  bank_set_t wake_pick_set_q;
  logic wake;
  bank_set_t wake_set;
  bank_set_t waking_q;

  assign wake_due = is_ready & gated_q & on_i & ~fault_i & want_on;

  always_comb begin
    wake_pick = '0;
    wake_pick_bank = '0;
    for (int unsigned bank = NumBanks; bank > 0; bank--) begin
      if (wake_due[bank-1]) begin
        wake_pick = '0;
        wake_pick[bank-1] = 1'b1;
        wake_pick_bank = bank_id_t'(bank - 1);
      end
    end
  end

  assign wake = wake_pick_valid_q && !enter_busy_i && (|(wake_pick_set_q & wake_due));
  assign wake_set = wake ? wake_pick_set_q : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wake_pick_valid_q <= 1'b0;
      wake_pick_bank_q <= '0;
      wake_pick_set_q <= '0;
      gated_q <= '0;
      waking_q <= '0;
    end else begin
      wake_pick_valid_q <= (|wake_due) && !wake && !load_i;
      wake_pick_bank_q  <= wake_pick_bank;
      wake_pick_set_q   <= wake_pick;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        gated_q[bank] <= is_ready[bank] && !wake_set[bank] && !load_i
            && (gated_q[bank] || state_i[bank] != PowerOn);
      end
      waking_q <= load_i ? '0 : ((waking_q | wake_set) & ~wake_end_i & ~retire_i);
    end
  end

  // power wants. The spare chosen in this cycle stays on too, so that gating and the exchange
  // never take one bank.
  logic gate_ok;
  bank_set_t keep_on;

  assign gate_ok = gate_spares_i && init_seen_i && pace_running && !arm
      && !(armed_valid_q && !chosen_valid_q);
  assign keep_on = chosen_set_q | (choose ? spare_set : '0) | fault_i;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic retain_hold;
      logic retain_new;
      logic switch_off;
      retain_hold = want_q[bank] == WantRetain && gate_spares_i && is_ready[bank];
      retain_new = want_q[bank] == WantOn && gate_ok && is_ready[bank] && settled[bank]
          && !gated_q[bank];
      switch_off = gate_retired_i && is_retired[bank] && settled[bank];
      want_d[bank] = WantOn;
      if (keep_on[bank]) begin
        want_d[bank] = WantOn;
      end else if (retain_hold || retain_new) begin
        want_d[bank] = WantRetain;
      end else if (switch_off) begin
        want_d[bank] = WantOff;
      end
      if (load_i) begin
        want_d[bank] = (gate_retired_i && load_role_i[bank] == RoleRetired && !fault_i[bank])
            ? WantOff : WantOn;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      want_q <= '0;
    end else begin
      want_q <= want_d;
    end
  end

  // power errors: a ready spare is retired at once, a bank in service becomes suspect
  logic [WakeFailWidth-1:0] wake_fails_q;
  logic [EngineCountWidth-1:0] wake_fail_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      power_suspect_q <= '0;
      wake_fail_count_q <= '0;
      wake_fails_q <= '0;
    end else begin
      if (load_i) begin
        power_suspect_q <= '0;
      end else if (init_seen_i) begin
        power_suspect_q <= power_suspect_q | (in_service & fault_i);
      end
      // the failures of a cycle are counted in the next, off the path of the test ends
      wake_fail_count_q <= wake_fail_count_i;
      if (wake_fails_q > ~WakeFailWidth'(wake_fail_count_q)) begin
        wake_fails_q <= '1;
      end else begin
        wake_fails_q <= wake_fails_q + WakeFailWidth'(wake_fail_count_q);
      end
    end
  end

  assign want_o = want_q;
  assign arm_o = arm;
  assign armed_valid_o = armed_valid_q;
  assign armed_bank_o = armed_bank_q;
  assign armed_set_o = armed_set_q;
  assign pace_cycles_o = pace_q;
  assign slot_measured_o = slot_measured_q;
  assign slot_cycles_o = slot_cycles_q;
  assign chosen_valid_o = chosen_valid_q;
  assign chosen_bank_o = chosen_bank_q;
  assign chosen_set_o = chosen_set_q;
  assign spare_ok_o = spare_ok;
  assign wake_o = wake;
  assign wake_bank_o = wake_pick_bank_q;
  assign wake_set_o = wake_set;
  assign waking_o = waking_q;
  assign power_suspect_o = power_suspect_q;
  assign ready_retire_o = is_ready & fault_i;
  assign wake_fails_o = wake_fails_q;

endmodule
