// reset in each handshake state, with the power controller finishing the old handshake after it,
// and an APB access, an event and tready in the first cycle after reset; the boot power phase
// follows the late acknowledges
localparam int PwrResetOnBank = 1;
localparam int PwrResetDeadBank = 5;
localparam int PwrResetLateRise = 700;

// reset for four cycles in mid-traffic; in the first cycle after it an APB read, an event on
// channel 0 and tready high
task automatic pwr_reset_pulse(input string what);
  int unsigned rdata;
  bit slverr;
  longint release_at;
  @(negedge clk);
  rst_n = 1'b0;
  tdc.all_off();
  tdc.stop_slots();
  wait_cycles(3);
  release_at = cycle + 1;
  tdc.schedule_event(release_at, 0, 17);
  axis.low_until = 0;
  axis.high_until = release_at + 1;
  fork
    begin
      apb.read(BootStatusOffset, rdata, slverr);
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
      release_cycle = cycle;
    end
  join
  $display("%s: reset released at %0d, BOOT_STATUS 0x%02x read in its first cycle, done at %0d",
           what, release_at, rdata, apb.last_done);
  if (slverr || apb.last_done != release_at + 2) begin
    tb_error($sformatf("%s: the APB access of the first cycle after reset completed at %0d%s",
                       what, apb.last_done, slverr ? " with pslverr" : ""));
  end
  if (rdata[2:0] != BootPhasePower || rdata[4]) begin
    tb_error($sformatf("%s: BOOT_STATUS 0x%02x in the first cycle after reset, expected the power phase",
                       what, rdata));
  end
  if (m_axis_tvalid !== 1'b0) begin
    tb_error($sformatf("%s: m_axis_tvalid high after reset", what));
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    if (bank_pwr_req[bank] !== 1'b0 || bank_pwr_ret[bank] !== 1'b0) begin
      tb_error($sformatf("%s: bank %0d request %b mode %b after reset", what, bank,
                         bank_pwr_req[bank], bank_pwr_ret[bank]));
    end
  end
endtask

// boot after the pulse: the power phase lasts until every acknowledge of a bank that has not
// failed has been low for 1,024 cycles after the last of the late ones fell, two or three cycles
// after the pin
task automatic pwr_reset_boot(input string what, input logic [63:0] dead);
  int unsigned data;
  longint last_fall = release_cycle;
  longint in_phase = -1;
  longint phase_left = -1;
  fork
    poll_boot_status(0);
  join_none
  wait_init(-1);
  wait_cycles(400);
  foreach (boot_samples[index]) begin
    if (boot_samples[index].phase == BootPhasePower) begin
      in_phase = boot_samples[index].done;
    end else if (phase_left < 0) begin
      phase_left = boot_samples[index].done;
    end
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    longint fall = power.last_ack_high[bank];
    if (!dead[bank] && fall > last_fall) begin
      last_fall = fall;
    end
  end
  $display("%s: last acknowledge fell at %0d, power phase seen until %0d and left by %0d, boot_done_o at %0d",
           what, last_fall, in_phase, phase_left, boot_done_cycle);
  if (in_phase < last_fall + 2 + BootPowerCycles - PwrReadSlack ||
      phase_left > last_fall + 3 + BootPowerCycles + 8 + PwrReadSlack) begin
    tb_error($sformatf("%s: power phase seen until %0d and left by %0d, the last acknowledge fell at %0d",
                       what, in_phase, phase_left, last_fall));
  end
  if (fuse.first_request < phase_left + PhysWordsPerBank - PwrReadSlack) begin
    tb_error($sformatf("%s: fuse word 0 requested at %0d, before the power phase and the clear",
                       what, fuse.first_request));
  end
  // the power controller model's own prediction of the phase holds while no bank fails
  if (dead == 0) begin
    check_boot_phases();
  end
  if (power.phase_dead != dead) begin
    tb_error($sformatf("%s: the pins leave banks 0x%0x dead, expected 0x%0x", what,
                       power.phase_dead, dead));
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    expect_power_state(bank, PowerOn, dead[bank], what);
    if (pwr_edge_at(bank, PwrLogRequest, 1'b1, release_cycle) >= 0) begin
      tb_error($sformatf("%s: request of bank %0d rose during boot", what, bank));
    end
  end
  rd(ch_reg("REJ_NOSLOT", 0), data);
  if (data != 1) begin
    tb_error($sformatf("%s: the event in the first cycle after reset gave CH_REJ_NOSLOT %0d",
                       what, data));
  end
  pcs_boot_expect_reports();
endtask

task automatic test_pwr_reset();
  pwr_arming_t last;
  logic [63:0] dead;
  int spare;
  int off_spare;
  int leaving;
  int popped;
  longint rise;
  longint fall;
  longint at;

  // entering: the acknowledge of the gating rises after the reset and falls again; a bank in
  // service loses power during the reset and comes back 300 cycles later
  pwr_edge_setup();
  power_answer_after(EveryBank, EdgeRise, PwrResetLateRise);
  power_finish_after_reset(EveryBank, 1'b1);
  wait_any_request(1'b1, cycle, 4 * PwrEdgeSlot, spare, rise);
  if (spare < 0) begin
    tb_error("no spare gated");
    return;
  end
  wait_until(rise + 100);
  power_answer_after(spare, EdgeFall, 300);
  power_high_at_reset(PwrResetOnBank, 300);
  $display("pwr_reset: spare %0d entering from %0d, reset at %0d", spare, rise, cycle);
  if (power.pin_state(spare) != PowerEntering) begin
    tb_error($sformatf("spare %0d not entering at the reset", spare));
  end
  pwr_reset_pulse("pwr_reset entering");
  wait_pin_ack(spare, 1'b1, PwrResetLateRise, at);
  $display("pwr_reset: late acknowledge of spare %0d rose at %0d", spare, at);
  if (at < 0 || at < rise + PwrResetLateRise - 2) begin
    tb_error($sformatf("the acknowledge of spare %0d rose at %0d, not after the reset", spare, at));
  end
  pwr_reset_boot("pwr_reset entering", '0);

  // off and leaving: one spare retained, the other woken, both answered late after the reset, and a
  // bank in service that does not come up
  power_defaults();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrEdgePaceUnits, 4 * PwrEdgeSlot, PwrEdgeSlot);
  pwr_wait_tests(2, 400_000);
  pwr_monitor_start(1'b1);
  wait_both_retained(200_000, 0, spare, off_spare, at, last);
  if (spare < 0) begin
    tb_error("never two spares retained");
    return;
  end
  power_silent(EveryBank, EdgeFall, 1'b1);
  wait_any_request(1'b0, cycle, 4 * PwrEdgeSlot, leaving, fall);
  pwr_monitor_stop();
  if (leaving < 0) begin
    tb_error("no spare woken");
    return;
  end
  off_spare = leaving == spare ? off_spare : spare;
  power_silent(EveryBank, EdgeFall, 1'b0);
  power_silent(leaving, EdgeFall, 1'b1);
  power_answer_after(off_spare, EdgeFall, 500);
  power_high_at_reset(PwrResetDeadBank, 2 * BootPowerCycles);
  wait_cycles(50);
  $display("pwr_reset: spare %0d off, spare %0d leaving from %0d, reset at %0d", off_spare,
           leaving, fall, cycle);
  if (power.pin_state(off_spare) != PowerOff || power.pin_state(leaving) != PowerLeaving) begin
    tb_error($sformatf("spares %0d and %0d in states %0d and %0d at the reset", off_spare, leaving,
                       power.pin_state(off_spare), power.pin_state(leaving)));
  end
  pwr_reset_pulse("pwr_reset off and leaving");
  wait_cycles(400);
  power_silent(leaving, EdgeFall, 1'b0);
  dead = '0;
  dead[PwrResetDeadBank] = 1'b1;
  pwr_reset_boot("pwr_reset off and leaving", dead);
  expect_power_retire(PwrResetDeadBank, PowerErrBoot);

  // the block runs on with the bank that did not come up retired
  pwr_configure(pwr_ctrl(1'b1, 1'b1), PwrPaceUnits, PwrTimeoutReset, PwrSlot);
  pwr_wait_tests(1, 400_000);
  expect_rotation_goes_on(2, 60_000, "pwr_reset after the boot");
  pwr_finish("pwr_reset", 32'h1fff);
endtask
