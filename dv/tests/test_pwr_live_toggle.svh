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

// the wake check of a spare after its acknowledge fell, and where it went next
task automatic expect_wake_check(input int bank, input longint answer, input string what,
                                 output longint ready_at);
  int unsigned state;
  bank_power_t value;
  longint deadline = cycle + 4000;
  ready_at = -1;
  do begin
    wait_cycles(16);
    rd(bank_state_reg(bank), state);
    read_bank_power(bank, value);
  end while ((bank_role_of(state) == PwrRoleTesting || value.waking) && cycle < deadline);
  ready_at = cycle;
  $display("%s: spare %0d role %0d after its check by %0d, %0d reads since its wake", what, bank,
           bank_role_of(state), cycle, reads[bank] - pwr_wake_reads[bank]);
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
  expect_wake_check(spare, answer, "pwr_live_toggle, gating on while leaving", ready_at);
  wait_cycles(64);
  read_rot_status(rot);
  gated_again = pwr_edge_at(spare, PwrLogRequest, 1'b1, answer);
  $display("pwr_live_toggle: spare %0d gated again at %0d, chosen %0d (ROT_STATUS chooses %0d)",
           spare, gated_again, rot.chosen && rot.chosen_bank == spare, rot.chosen_bank);
  // the monitor judges whether the spare had to be gated again; one of the two must have happened
  // unless the pace expired meanwhile
  if (gated_again < 0 && !(rot.chosen && rot.chosen_bank == spare) &&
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
  expect_wake_check(chosen, answer, "pwr_live_toggle, gating off while leaving", ready_at);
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
