// power gating monitor: sweeps of ROT_STATUS, BANK_STATE and BANK_POWER, judged with the pin
// edges against the rules of gating, wake, pace and spare choice. ROT_STATUS is read between
// every two bank registers, so an arming is placed within a few reads.

// margins for decisions that the specification places within four cycles plus a register read
localparam int PwrDecideSlack = 16;
localparam int PwrLateSlack = 96;
// longest an armed bank can wait for its exchange: a slot, its packet and the clear
localparam int PwrEdgeWindow = 200_000;
// BANK_STATE reads that may find a role changed around a BANK_POWER read
localparam int PwrRoleReads = 4;

typedef struct {
  longint lo;
  longint hi;
  int bank;
  bit suspect;
  bit seen;
  longint pace;
} pwr_arming_t;

typedef struct {
  bit valid;
  bit stable;
  longint start;
  longint finish;
  longint pace;
  int role[NumBanks];
  int owner[NumBanks];
  int seq[NumBanks];
  bit suspect[NumBanks];
  bank_power_t power[NumBanks];
  longint read_at[NumBanks];
  rot_status_t rot;
} pwr_snapshot_t;

bit pwr_mon_on;
bit pwr_mon_running;
// judging off while a test changes the configuration or plants errors
bit pwr_mon_hold;
bit pwr_mon_gate;
bit pwr_mon_retired;
int pwr_mon_gap = 0;
int pwr_debug;
longint pwr_mon_hold_until;

pwr_snapshot_t pwr_snap;
pwr_snapshot_t pwr_snap_prev;
rot_status_t pwr_rot_last;
pwr_arming_t pwr_armings[$];
rot_status_t pwr_rot_history[$];
bit pwr_sweep_armed;
longint pwr_unarmed_at = -1;
int pwr_late_flagged = -1;
longint pwr_edge_index;
longint pwr_wake_reads[NumBanks];
bit pwr_gated_since_test[NumBanks];
longint pwr_ready_since[NumBanks];

int pwr_stat_sweeps;
int pwr_stat_stable;
int pwr_stat_armings;
int pwr_stat_pace_judged;
longint pwr_stat_pace_min = -1;
int pwr_stat_late_judged;
int pwr_stat_retain_judged;
int pwr_stat_choice_judged;
int pwr_stat_exchanges;
int pwr_stat_exchange_checked;
int pwr_stat_rises_judged;
int pwr_stat_falls_judged;
int pwr_stat_role_rereads;

function automatic bit pwr_judging();
  return pwr_mon_on && !pwr_mon_hold && cycle >= pwr_mon_hold_until;
endfunction

// suspend judging for a while, e.g. after a configuration change has landed
function automatic void pwr_mon_quiet(longint cycles);
  if (cycle + cycles > pwr_mon_hold_until) begin
    pwr_mon_hold_until = cycle + cycles;
  end
endfunction

function automatic pwr_arming_t pwr_last_arming();
  pwr_arming_t none;
  none.lo = -1;
  none.hi = -1;
  none.bank = -1;
  none.seen = 1'b0;
  if (pwr_armings.size() == 0) begin
    return none;
  end
  return pwr_armings[$];
endfunction

// an arming of the bank seen in ROT_STATUS since the cycle
function automatic bit pwr_armed_since(int bank, longint since);
  for (int index = pwr_armings.size() - 1; index >= 0 && pwr_armings[index].hi >= since; index--) begin
    if (pwr_armings[index].bank == bank) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// an arming placed between two reads; the pace since the previous one is judged
task automatic pwr_note_arming(input int bank, input longint lo, input longint hi, input bit seen);
  pwr_arming_t arming;
  pwr_arming_t previous;
  int unsigned data;
  arming.lo = lo;
  arming.hi = hi;
  arming.bank = bank;
  arming.seen = seen;
  arming.pace = pwr_snap.pace;
  rd(bank_state_reg(bank), data);
  arming.suspect = get_field(data, "PCS_BANK_STATE_SUSPECT", 1) || pwr_snap.power[bank].suspect;
  previous = pwr_last_arming();
  pwr_armings.push_back(arming);
  pwr_stat_armings++;
  // an arming found only from its exchange may have come earlier than its lower bound
  if (previous.bank < 0 || !seen || !previous.seen || !pwr_judging() || arming.suspect ||
      arming.pace != previous.pace || arming.pace == 0) begin
    return;
  end
  pwr_stat_pace_judged++;
  if (pwr_stat_pace_min < 0 || hi - previous.lo < pwr_stat_pace_min) begin
    pwr_stat_pace_min = hi - previous.lo;
  end
  if (hi - previous.lo < arming.pace - PwrReadSlack) begin
    tb_error($sformatf(
             "bank %0d armed by %0d, the previous arming (bank %0d) was at %0d or later, closer than the pace of %0d cycles",
             bank,
             hi,
             previous.bank,
             previous.lo,
             arming.pace
             ));
  end
endtask

// two idle cycles after each read, so that the test's own accesses get the APB master
task automatic pwr_yield();
  wait_cycles(2);
endtask

// one read of ROT_STATUS: new armings, choices and late armings
task automatic pwr_track_rot();
  rot_status_t rot;
  rot_status_t last = pwr_rot_last;
  read_rot_status(rot);
  pwr_yield();
  pwr_rot_last = rot;
  pwr_rot_history.push_back(rot);
  if (pwr_rot_history.size() > 4 * NumBanks + 16) begin
    void'(pwr_rot_history.pop_front());
  end
  pwr_sweep_armed |= rot.armed;
  if (pwr_debug && (rot.armed != last.armed || rot.armed_bank != last.armed_bank ||
                    rot.chosen != last.chosen || rot.chosen_bank != last.chosen_bank)) begin
    $display("pwr_monitor: %0d: ROT_STATUS armed %0d bank %0d chosen %0d bank %0d tests_done %0d",
             rot.at, rot.armed, rot.armed_bank, rot.chosen, rot.chosen_bank, rot.tests_done);
  end
  if (rot.armed && (!last.armed || last.armed_bank != rot.armed_bank)) begin
    pwr_note_arming(rot.armed_bank, last.at - PwrReadSlack, rot.at, 1'b1);
  end
  if (last.armed && !rot.armed) begin
    pwr_unarmed_at = rot.at;
  end
  if (rot.chosen && (!last.chosen || last.chosen_bank != rot.chosen_bank)) begin
    pwr_judge_choice(rot, last);
  end
endtask

// the new choice is the ready spare whose test passed first
task automatic pwr_judge_choice(input rot_status_t rot, input rot_status_t last);
  int expected = -1;
  int best_age = -1;
  if (!pwr_judging() || !pwr_snap_prev.valid || !pwr_snap.valid) begin
    return;
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    int age;
    if (pwr_snap.role[bank] != PwrRoleReady || pwr_snap.power[bank].fault ||
        pwr_snap.power[bank].chosen || (last.chosen && last.chosen_bank == bank)) begin
      continue;
    end
    if (pwr_snap_prev.role[bank] != PwrRoleReady) begin
      continue;
    end
    age = test_age(rot.tests_done, pwr_snap.seq[bank]);
    if (age > best_age) begin
      best_age = age;
      expected = bank;
    end
  end
  if (expected < 0) begin
    return;
  end
  pwr_stat_choice_judged++;
  if (rot.chosen_bank != expected) begin
    tb_error($sformatf(
             "bank %0d chosen by %0d, the ready spare whose test passed first is bank %0d (test_seq %0d, tests_done %0d)",
             rot.chosen_bank,
             rot.at,
             expected,
             pwr_snap.seq[expected],
             rot.tests_done
             ));
  end
endtask

// no arming long after the pace expired while a spare is ready: judged on a sweep that saw no
// bank armed in any read and no bank leave service, since an arming can pass between two reads
task automatic pwr_judge_late(input rot_status_t rot);
  pwr_arming_t last = pwr_last_arming();
  longint due;
  int spare = -1;
  if (!pwr_judging() || !pwr_snap.valid || !pwr_snap_prev.valid || last.bank < 0 ||
      pwr_snap.pace == 0 || last.pace != pwr_snap.pace || pwr_sweep_armed || rot.no_spare) begin
    return;
  end
  for (int bank = 0; bank < NumBanks && spare < 0; bank++) begin
    if (pwr_snap.role[bank] == PwrRoleReady && pwr_snap_prev.role[bank] == PwrRoleReady &&
        !pwr_snap.power[bank].fault && pwr_ready_since[bank] >= 0) begin
      spare = bank;
    end
  end
  if (spare < 0) begin
    return;
  end
  due = last.hi + pwr_snap.pace;
  if (pwr_ready_since[spare] > due) begin
    due = pwr_ready_since[spare];
  end
  if (pwr_unarmed_at > due) begin
    due = pwr_unarmed_at;
  end
  pwr_stat_late_judged++;
  if (pwr_snap.start > due + PwrLateSlack && pwr_late_flagged != pwr_armings.size()) begin
    pwr_late_flagged = pwr_armings.size();
    tb_error($sformatf(
             "no arming from %0d to %0d: the last was by %0d, the pace is %0d cycles and bank %0d is ready since %0d",
             pwr_snap.start,
             rot.at,
             last.hi,
             pwr_snap.pace,
             spare,
             pwr_ready_since[spare]
             ));
  end
endtask

// a want that the role read before BANK_POWER does not allow is judged only against a role that
// held across the BANK_POWER read. A bank can pass its test just after the BANK_STATE read and be
// gated before the BANK_POWER read, so a changed role is taken with a fresh BANK_POWER read.
task automatic pwr_confirm_role(input int bank, inout pwr_snapshot_t snap);
  int unsigned data;
  bit held;
  for (int attempt = 0; attempt < PwrRoleReads; attempt++) begin
    if (snap.power[bank].want == WantOn || snap.role[bank] == PwrRoleReady ||
        snap.role[bank] == PwrRoleRetired) begin
      return;
    end
    rd(bank_state_reg(bank), data);
    pwr_yield();
    held = bank_role_of(data) == snap.role[bank];
    held &= get_field(data, "PCS_BANK_STATE_TEST_SEQ") == snap.seq[bank];
    if (held) begin
      return;
    end
    pwr_stat_role_rereads++;
    if (pwr_debug) begin
      $display("pwr_monitor: %0d: bank %0d went from role %0d to %0d around its BANK_POWER read",
               apb.last_done, bank, snap.role[bank], bank_role_of(data));
    end
    snap.read_at[bank] = apb.last_done;
    snap.role[bank] = bank_role_of(data);
    snap.owner[bank] = get_field(data, "PCS_BANK_STATE_OWNER");
    snap.seq[bank] = get_field(data, "PCS_BANK_STATE_TEST_SEQ");
    snap.suspect[bank] = get_field(data, "PCS_BANK_STATE_SUSPECT", 1);
    read_bank_power(bank, snap.power[bank]);
    pwr_yield();
  end
  tb_error($sformatf(
           "bank %0d changed its role in each of %0d reads around its BANK_POWER read",
           bank,
           PwrRoleReads
           ));
endtask

// one sweep of every bank
task automatic pwr_sweep();
  int unsigned data;
  rot_status_t first;
  pwr_snapshot_t snap;
  snap.valid = 1'b1;
  snap.start = cycle;
  pwr_track_rot();
  first = pwr_rot_last;
  rd(PaceStatusOffset, data);
  pwr_yield();
  snap.pace = longint'(data[25:0]);
  pwr_snap.pace = snap.pace;
  snap.stable = 1'b1;
  pwr_sweep_armed = pwr_rot_last.armed;
  for (int bank = 0; bank < NumBanks; bank++) begin
    rd(bank_state_reg(bank), data);
    snap.read_at[bank] = apb.last_done;
    pwr_yield();
    snap.role[bank] = bank_role_of(data);
    snap.owner[bank] = get_field(data, "PCS_BANK_STATE_OWNER");
    snap.seq[bank] = get_field(data, "PCS_BANK_STATE_TEST_SEQ");
    snap.suspect[bank] = get_field(data, "PCS_BANK_STATE_SUSPECT", 1);
    read_bank_power(bank, snap.power[bank]);
    pwr_yield();
    pwr_confirm_role(bank, snap);
    pwr_track_rot();
    if (pwr_rot_last.armed != first.armed || pwr_rot_last.armed_bank != first.armed_bank ||
        pwr_rot_last.chosen != first.chosen || pwr_rot_last.chosen_bank != first.chosen_bank ||
        pwr_rot_last.tests_done != first.tests_done) begin
      snap.stable = 1'b0;
    end
  end
  snap.rot = pwr_rot_last;
  snap.finish = cycle;
  pwr_stat_sweeps++;
  pwr_stat_stable += snap.stable;
  pwr_snap_prev = pwr_snap;
  pwr_snap = snap;
  pwr_judge_sweep();
  pwr_judge_edges();
  pwr_judge_late(pwr_rot_last);
endtask

// states that the registers must never show together
task automatic pwr_judge_states();
  int chosen_count = 0;
  for (int bank = 0; bank < NumBanks; bank++) begin
    bank_power_t value = pwr_snap.power[bank];
    int bank_role = pwr_snap.role[bank];
    bit requested = value.state == PowerEntering || value.state == PowerOff;
    chosen_count += value.chosen;
    if (!value.fault && requested && bank_role != PwrRoleReady && bank_role != PwrRoleRetired) begin
      tb_error($sformatf("bank %0d in role %0d has its power request high (BANK_POWER 0x%03x)",
                         bank, bank_role, value.raw));
    end
    if (!value.fault && value.state == PowerLeaving && bank_role != PwrRoleReady &&
        bank_role != PwrRoleRetired) begin
      tb_error($sformatf("bank %0d in role %0d is leaving retention (BANK_POWER 0x%03x)", bank,
                         bank_role, value.raw));
    end
    if (value.chosen && (value.want != WantOn || (bank_role != PwrRoleReady &&
                                                  bank_role != PwrRoleTesting))) begin
      tb_error($sformatf("chosen bank %0d in role %0d, BANK_POWER 0x%03x", bank, bank_role,
                         value.raw));
    end
    if (value.waking && bank_role != PwrRoleReady && bank_role != PwrRoleTesting) begin
      tb_error($sformatf("bank %0d waking in role %0d", bank, bank_role));
    end
    if (value.suspect && bank_role != PwrRoleAccumulate && bank_role != PwrRoleReadout &&
        bank_role != PwrRoleRetired) begin
      tb_error($sformatf("bank %0d suspect after a power error in role %0d", bank, bank_role));
    end
    if (value.want != WantOn && bank_role != PwrRoleReady && bank_role != PwrRoleRetired) begin
      tb_error($sformatf("the rotation asks for bank %0d in role %0d to be off (BANK_POWER 0x%03x)",
                         bank, bank_role, value.raw));
    end
  end
  if (chosen_count > 1 && pwr_snap.stable) begin
    tb_error($sformatf("%0d banks show BANK_POWER.chosen", chosen_count));
  end
  if (pwr_snap.stable && pwr_snap.rot.chosen && pwr_snap.rot.chosen_bank < NumBanks &&
      !pwr_snap.power[pwr_snap.rot.chosen_bank].chosen) begin
    tb_error($sformatf("ROT_STATUS chooses bank %0d, its BANK_POWER.chosen is clear",
                       pwr_snap.rot.chosen_bank));
  end
endtask

task automatic pwr_judge_sweep();
  pwr_arming_t last = pwr_last_arming();
  bit roles_same = pwr_snap_prev.valid;
  if (pwr_judging()) begin
    pwr_judge_states();
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    if (pwr_snap.role[bank] != PwrRoleReady) begin
      pwr_ready_since[bank] = -1;
    end else if (pwr_ready_since[bank] < 0 && pwr_snap_prev.valid) begin
      pwr_ready_since[bank] = pwr_snap.read_at[bank];
    end
    if (pwr_snap_prev.valid && pwr_snap_prev.role[bank] != pwr_snap.role[bank]) begin
      roles_same = 1'b0;
    end
  end
  if (!pwr_snap_prev.valid) begin
    return;
  end

  // exchanges: a bank left service, and a spare took its role and owner
  for (int bank = 0; bank < NumBanks; bank++) begin
    int old_role = pwr_snap_prev.role[bank];
    int new_role = pwr_snap.role[bank];
    if (old_role > PwrRoleReadout || new_role <= PwrRoleReadout) begin
      continue;
    end
    pwr_stat_exchanges++;
    if (!pwr_armed_since(bank, pwr_snap_prev.start - PwrEdgeWindow)) begin
      pwr_note_arming(bank, pwr_snap_prev.read_at[bank] - PwrReadSlack, pwr_snap.read_at[bank],
                      1'b0);
    end
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    if (pwr_snap_prev.role[bank] > PwrRoleReadout && pwr_snap.role[bank] <= PwrRoleReadout) begin
      pwr_judge_entry(bank);
    end
  end

  // a ready spare left on through a whole sweep while the pace ran
  if (!pwr_judging() || !pwr_mon_gate || pwr_snap.pace == 0 || !roles_same ||
      !pwr_snap.stable || !pwr_snap_prev.stable || last.bank < 0) begin
    return;
  end
  if (pwr_snap.rot.armed && !pwr_snap.rot.chosen) begin
    return;
  end
  if (pwr_snap.finish - last.lo >= pwr_snap.pace - PwrDecideSlack) begin
    return;
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    bank_power_t earlier = pwr_snap_prev.power[bank];
    bank_power_t now = pwr_snap.power[bank];
    if (pwr_snap.role[bank] != PwrRoleReady || earlier.fault || now.fault || earlier.chosen ||
        now.chosen || pwr_snap_prev.read_at[bank] < last.hi + PwrDecideSlack) begin
      continue;
    end
    pwr_stat_retain_judged++;
    if (earlier.state != PowerOn || now.state != PowerOn) begin
      continue;
    end
    tb_error($sformatf(
             "ready spare %0d stayed on from %0d to %0d while the pace of %0d cycles ran from the arming by %0d",
             bank,
             pwr_snap_prev.read_at[bank],
             pwr_snap.read_at[bank],
             pwr_snap.pace,
             last.hi
             ));
  end
endtask

// the ROT_STATUS read last before a cycle, or first after it
function automatic rot_status_t pwr_rot_around(longint at, bit after);
  rot_status_t found;
  found.at = -1;
  foreach (pwr_rot_history[index]) begin
    if (!after && pwr_rot_history[index].at <= at) begin
      found = pwr_rot_history[index];
    end
    if (after && pwr_rot_history[index].at >= at && found.at < 0) begin
      found = pwr_rot_history[index];
    end
  end
  return found;
endfunction

// a spare that entered service was the chosen one: no other spare was chosen both before and after
// its entry, and one that was checked after a retention had its wake check
task automatic pwr_judge_entry(input int entered);
  rot_status_t entry_before = pwr_rot_around(pwr_snap_prev.read_at[entered], 1'b0);
  rot_status_t entry_after = pwr_rot_around(pwr_snap.read_at[entered], 1'b1);
  if (entry_before.at >= 0 && entry_before.chosen && entry_before.chosen_bank == entered) begin
    pwr_stat_exchange_checked++;
  end
  if (pwr_judging() && entry_before.at >= 0 && entry_after.at >= 0 && entry_before.chosen && entry_after.chosen &&
      entry_before.chosen_bank == entry_after.chosen_bank && entry_before.chosen_bank != entered &&
      pwr_snap.role[entry_before.chosen_bank] > PwrRoleReadout) begin
    tb_error($sformatf("bank %0d entered service between %0d and %0d while bank %0d was chosen",
                       entered, entry_before.at, entry_after.at, entry_before.chosen_bank));
  end
  if (pwr_gated_since_test[entered] && reads[entered] - pwr_wake_reads[entered] < 1024) begin
    tb_error($sformatf(
             "bank %0d entered service after a retention with %0d reads since its wake, no wake check",
             entered,
             reads[entered] - pwr_wake_reads[entered]
             ));
  end
  pwr_gated_since_test[entered] = 1'b0;
endtask

// every request edge since the last sweep: gating only of ready spares while the pace runs and
// never of the chosen one, wakes only of the chosen spare
task automatic pwr_judge_edges();
  pwr_arming_t last = pwr_last_arming();
  while (pwr_edge_index < power.edges.size()) begin
    int bank = power.edges[pwr_edge_index].bank;
    longint at = power.edges[pwr_edge_index].at;
    bit value = power.edges[pwr_edge_index].value;
    if (power.edges[pwr_edge_index].kind != PwrLogRequest) begin
      pwr_edge_index++;
      continue;
    end
    // edges after the last bank read of this sweep wait for the next one
    if (at > pwr_snap.read_at[bank]) begin
      break;
    end
    pwr_edge_index++;
    if (pwr_debug) begin
      $display("pwr_monitor: %0d: request of bank %0d %s, role %0d then %0d", at, bank,
               value ? "rose" : "fell", pwr_snap_prev.role[bank], pwr_snap.role[bank]);
    end
    if (value) begin
      if (pwr_snap.role[bank] == PwrRoleReady) begin
        pwr_gated_since_test[bank] = 1'b1;
      end
      if (!pwr_judging() || pwr_snap.power[bank].fault || !pwr_snap_prev.valid ||
          at <= pwr_snap_prev.read_at[bank]) begin
        continue;
      end
      pwr_stat_rises_judged++;
      if (pwr_snap.role[bank] == PwrRoleRetired) begin
        if (!pwr_mon_retired) begin
          tb_error($sformatf("retired bank %0d switched off at %0d without gate_retired", bank, at));
        end
        continue;
      end
      // a bank seen in service can have been exchanged, tested and gated within one long sweep,
      // which is left unjudged; a gating sooner than a test can take is judged
      if (pwr_snap_prev.role[bank] <= PwrRoleReadout && at - pwr_snap_prev.read_at[bank] > 3000) begin
        continue;
      end
      if (pwr_snap.role[bank] != PwrRoleReady || pwr_snap_prev.role[bank] <= PwrRoleReadout) begin
        tb_error($sformatf("request of bank %0d rose at %0d, its role went from %0d to %0d", bank,
                           at, pwr_snap_prev.role[bank], pwr_snap.role[bank]));
      end else if (!pwr_mon_gate) begin
        tb_error($sformatf("ready spare %0d gated at %0d without gate_spares", bank, at));
      end else if (pwr_snap_prev.rot.chosen && pwr_snap.rot.chosen &&
                   pwr_snap_prev.rot.chosen_bank == bank && pwr_snap.rot.chosen_bank == bank) begin
        tb_error($sformatf("chosen spare %0d gated at %0d", bank, at));
      end else if (last.bank >= 0 && last.hi < at && pwr_snap.pace != 0 &&
                   at - last.hi > pwr_snap.pace + PwrDecideSlack) begin
        tb_error($sformatf(
                 "spare %0d gated at %0d, the pace of %0d cycles from the arming by %0d had expired",
                 bank,
                 at,
                 pwr_snap.pace,
                 last.hi
                 ));
      end
    end else begin
      rot_status_t fall_after = pwr_rot_around(at, 1'b1);
      bit chosen = fall_after.at < 0 || (fall_after.chosen && fall_after.chosen_bank == bank);
      if (!pwr_judging() || pwr_snap.power[bank].fault || !pwr_mon_gate ||
          pwr_snap.role[bank] == PwrRoleRetired) begin
        continue;
      end
      pwr_stat_falls_judged++;
      if (!chosen) begin
        tb_error($sformatf("spare %0d woken at %0d without being chosen", bank, at));
      end
    end
  end
endtask

task automatic pwr_monitor_start(input bit gate, input bit retired = 1'b1);
  pwr_mon_gate = gate;
  pwr_mon_retired = retired;
  void'($value$plusargs("pwr_debug=%d", pwr_debug));
  pwr_mon_on = 1'b1;
  pwr_snap.valid = 1'b0;
  pwr_snap_prev.valid = 1'b0;
  pwr_edge_index = power.edges.size();
  for (int bank = 0; bank < NumBanks; bank++) begin
    pwr_wake_reads[bank] = reads[bank];
    pwr_gated_since_test[bank] = pin_request(bank);
    pwr_ready_since[bank] = -1;
  end
  read_rot_status(pwr_rot_last);
  pwr_rot_history.delete();
  // an arming already open when the monitor starts has no known start
  if (pwr_rot_last.armed) begin
    pwr_arming_t open_arming;
    open_arming.bank = pwr_rot_last.armed_bank;
    open_arming.lo = -1;
    open_arming.hi = pwr_rot_last.at;
    open_arming.seen = 1'b0;
    open_arming.suspect = 1'b0;
    open_arming.pace = -1;
    pwr_armings.push_back(open_arming);
  end
  fork
    begin
      logic [NumBanks-1:0] last_request = bank_pwr_req;
      while (pwr_mon_on) begin
        @(bank_pwr_req);
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (last_request[bank] === 1'b1 && bank_pwr_req[bank] !== 1'b1) begin
            pwr_wake_reads[bank] = reads[bank];
          end
        end
        last_request = bank_pwr_req;
      end
    end
    begin
      pwr_mon_running = 1'b1;
      while (pwr_mon_on) begin
        pwr_sweep();
        if (pwr_mon_gap > 0) begin
          wait_cycles(pwr_mon_gap);
        end
      end
      pwr_mon_running = 1'b0;
    end
  join_none
endtask

task automatic pwr_monitor_stop();
  pwr_mon_on = 1'b0;
  while (pwr_mon_running) begin
    wait_cycles(8);
  end
endtask

task automatic pwr_monitor_report(input string what);
  $display(
      "%s: monitor: %0d sweeps (%0d stable), %0d armings (%0d pace intervals judged, shortest %0d cycles), %0d late checks, %0d choices judged, %0d exchanges (%0d checked), %0d rises and %0d falls judged, %0d roles read again",
      what, pwr_stat_sweeps, pwr_stat_stable, pwr_stat_armings, pwr_stat_pace_judged,
      pwr_stat_pace_min, pwr_stat_late_judged, pwr_stat_choice_judged, pwr_stat_exchanges,
      pwr_stat_exchange_checked, pwr_stat_rises_judged, pwr_stat_falls_judged,
      pwr_stat_role_rereads);
endtask
