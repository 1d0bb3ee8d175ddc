// gating of spares turned off and on live while a spare is entering or leaving retention; the
// power controller holds the handshake until the new value is in force
localparam int PwrToggleTimeout = 40_000;

// a commit of the gating on channel 0 alone, and the boundary that puts it in force
task automatic toggle_gating(input bit gate, output longint landing);
  landing = tdc.next_slot[0];
  if (landing - cycle < 80) begin
    landing += PwrEdgeSlot;
  end
  pwr_mon_hold = 1'b1;
  commit_power(pwr_ctrl(gate, 1'b1), PwrEdgePaceUnits, PwrToggleTimeout, 1);
  wait_until(landing + 1);
  if (tdc.last_slot[0] != landing) begin
    tb_error($sformatf("channel 0's boundary expected at %0d came at %0d", landing,
                       tdc.last_slot[0]));
  end
  pwr_mon_gate = gate;
  pwr_mon_quiet(2000);
  pwr_mon_hold = 1'b0;
endtask

// the wake check of a spare after its acknowledge fell, and where it went next. BANK_POWER is read
// ahead of BANK_STATE, so that a choice is taken only from a read that came before any exchange;
// chosen and last are the choice and the monitor's last arming at the last such read.
task automatic expect_wake_check(input int bank, input longint answer, input string what,
                                 output longint ready_at, output bit chosen,
                                 output pwr_arming_t last);
  int unsigned state;
  bank_power_t value;
  bit running;
  longint deadline = cycle + 4000;
  ready_at = -1;
  chosen = 1'b0;
  last = pwr_last_arming();
  do begin
    wait_cycles(16);
    read_bank_power(bank, value);
    rd(bank_state_reg(bank), state);
    running = bank_role_of(state) == PwrRoleTesting || value.waking;
    if (bank_role_of(state) > PwrRoleReadout) begin
      chosen = value.chosen;
      last = pwr_last_arming();
    end
  end while (running && cycle < deadline);
  ready_at = cycle;
  $display("%s: spare %0d role %0d after its check by %0d, %0d reads since its wake, chosen %0d",
           what, bank, bank_role_of(state), cycle, reads[bank] - pwr_wake_reads[bank], chosen);
  if (reads[bank] - pwr_wake_reads[bank] < 1024) begin
    tb_error($sformatf("%s: spare %0d back without a wake check", what, bank));
  end
  if (bank_role_of(state) == PwrRoleTesting || bank_role_of(state) == PwrRoleRetired) begin
    tb_error($sformatf("%s: spare %0d in role %0d after its wake check", what, bank,
                       bank_role_of(state)));
  end
endtask

task automatic test_pwr_live_toggle();
  rot_status_t rot;
  int spare;
  int other;
  int chosen;
  longint rise;
  longint fall;
  longint answer;
  longint landing;
  longint ready_at;
  longint gated_again;
  bit seen;
  bit served;
  bit chosen_at_end;
  pwr_arming_t last_at_end;
  int unsigned state;

  pwr_boot();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrEdgePaceUnits, PwrToggleTimeout, PwrEdgeSlot);
  pwr_wait_tests(2, 400_000);
  pwr_monitor_start(1'b1);

  // gating off while a spare is entering: the handshake completes, then the spare is woken
  power_silent(EveryBank, EdgeRise, 1'b1);
  wait_any_request(1'b1, cycle, 4 * PwrEdgeSlot, spare, rise);
  if (spare < 0) begin
    tb_error("no spare gated");
    return;
  end
  power_silent(EveryBank, EdgeRise, 1'b0);
  power_silent(spare, EdgeRise, 1'b1);
  power_silent(spare, EdgeFall, 1'b1);
  toggle_gating(1'b0, landing);
  wait_cycles(100);
  $display("pwr_live_toggle: spare %0d entering from %0d, gating off from %0d", spare, rise,
           landing);
  if (!pin_request(spare) || pin_ack(spare)) begin
    tb_error($sformatf("spare %0d left entering before its acknowledge rose", spare));
  end
  power_silent(spare, EdgeRise, 1'b0);
  wait_pin_ack(spare, 1'b1, 400, answer);
  wait_pin_request(spare, 1'b0, 40, fall);
  $display("pwr_live_toggle: acknowledge rose at %0d, request fell at %0d", answer, fall);
  if (answer < 0 || fall < 0 || fall < answer + 2) begin
    tb_error($sformatf("spare %0d: acknowledge at %0d, request fell at %0d", spare, answer, fall));
  end

  // gating on while the same spare is leaving: the check runs to its end, then the spare is gated
  // again while the pace runs and it is not chosen
  toggle_gating(1'b1, landing);
  wait_cycles(100);
  $display("pwr_live_toggle: spare %0d leaving from %0d, gating on from %0d", spare, fall, landing);
  if (pin_request(spare) || !pin_ack(spare)) begin
    tb_error($sformatf("spare %0d left leaving before its acknowledge fell", spare));
  end
  power_silent(spare, EdgeFall, 1'b0);
  wait_pin_ack(spare, 1'b0, 400, answer);
  expect_wake_check(spare, answer, "pwr_live_toggle, gating on while leaving", ready_at,
                    chosen_at_end, last_at_end);
  wait_cycles(64);
  read_rot_status(rot);
  rd(bank_state_reg(spare), state);
  gated_again = pwr_edge_at(spare, PwrLogRequest, 1'b1, answer);
  served = bank_role_of(state) <= PwrRoleReadout;
  $display("pwr_live_toggle: spare %0d gated again at %0d, chosen %0d (ROT_STATUS chooses %0d), role %0d",
           spare, gated_again, rot.chosen && rot.chosen_bank == spare, rot.chosen_bank,
           bank_role_of(state));
  // the monitor judges whether the spare had to be gated again. A chosen spare is never gated and
  // may be exchanged in the cycle in which its check ends; a spare that is not chosen is gated
  // again unless the pace expired meanwhile.
  if (gated_again >= 0 && chosen_at_end) begin
    tb_error($sformatf("spare %0d gated again at %0d, it was chosen when its check ended", spare,
                       gated_again));
  end
  if (served && !chosen_at_end && last_at_end.lo + pwr_snap.pace > cycle) begin
    tb_error($sformatf("spare %0d in service after its check, not chosen and the pace running",
                       spare));
  end
  if (gated_again < 0 && !served && !(rot.chosen && rot.chosen_bank == spare) &&
      pwr_last_arming().lo + pwr_snap.pace > cycle) begin
    tb_error($sformatf("spare %0d neither gated again nor chosen while the pace ran", spare));
  end

  // gating off while a chosen spare is leaving: it is checked and serves its arming, and the other
  // spare, retained, is woken and checked too
  power_silent(EveryBank, EdgeFall, 1'b1);
  wait_any_request(1'b0, cycle, 4 * PwrEdgeSlot, chosen, fall);
  power_silent(EveryBank, EdgeFall, 1'b0);
  power_silent(chosen, EdgeFall, 1'b1);
  if (chosen < 0) begin
    tb_error("no chosen spare woken");
    return;
  end
  read_rot_status(rot);
  $display("pwr_live_toggle: spare %0d woken at %0d for bank %0d", chosen, fall, rot.armed_bank);
  toggle_gating(1'b0, landing);
  wait_cycles(100);
  if (pin_request(chosen) || !pin_ack(chosen)) begin
    tb_error($sformatf("spare %0d left leaving before its acknowledge fell", chosen));
  end
  power_silent(chosen, EdgeFall, 1'b0);
  wait_pin_ack(chosen, 1'b0, 400, answer);
  expect_wake_check(chosen, answer, "pwr_live_toggle, gating off while leaving", ready_at,
                    chosen_at_end, last_at_end);
  if (!chosen_at_end) begin
    tb_error($sformatf("spare %0d woken for an arming, not chosen when its check ended", chosen));
  end
  if (rot.armed) begin
    wait_role(rot.armed_bank, PwrRoleTesting, 3 * PwrEdgeSlot, seen);
    if (!seen) begin
      tb_error($sformatf("armed bank %0d never exchanged", rot.armed_bank));
    end
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    if (pin_request(bank) && !pwr_snap.power[bank].fault) begin
      tb_error($sformatf("bank %0d still requested off with gating off", bank));
    end
  end
  if (pwr_request_edges(1'b1, landing, cycle) != 0) begin
    tb_error("a spare gated after gating was turned off");
  end
  pwr_finish("pwr_live_toggle");
endtask
