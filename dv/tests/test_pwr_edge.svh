// an exchange placed against the end of the chosen spare's wake check: the wake is held at the
// power controller and the armed bank's packet at the stream sink, then both are let go so that
// the check ends a chosen number of cycles before or after the armed bank becomes idle
localparam int PwrEdgeSlot = 12_000;
localparam int PwrEdgePaceUnits = 12;
// cycles from the sink letting a waiting packet go to the armed bank's clear, less the cycles from
// the acknowledge fall to the check's last read: the readout sends 256 beats and clears behind
// them, the check reads 1,024 words after the synchronizer
localparam int PwrEdgeBase = -12;

typedef struct {
  bit placed;
  int spare;
  int armed;
  int channel;
  longint arming;
  longint wake;
  longint released;
  longint answer;
  longint check_end;
  longint idle;
  longint exchange_low;
  longint exchange_high;
  longint offset;
} pwr_round_t;

longint pwr_edge_correction;

// the clear of a bank in the access trace: the write after from that completes the set of all
// 1,024 words, since the clear writes every word once and the writes of a drain or of the next
// test cannot complete it earlier
function automatic longint trace_clear_end(longint from);
  bit written[1024];
  int count = 0;
  foreach (trace[index]) begin
    if (trace[index].write && trace[index].at > from && !written[trace[index].addr]) begin
      written[trace[index].addr] = 1'b1;
      count++;
      if (count == 1024) begin
        return trace[index].at;
      end
    end
  end
  return -1;
endfunction

// let the held wake go and wait for the exchange, when a round cannot be placed
task automatic pwr_round_skip(input pwr_round_t round, input string why);
  $display("pwr_edge: arming of bank %0d with spare %0d at %0d not placed: %s", round.armed,
           round.spare, round.arming, why);
  axis.low_until = 0;
  power_silent(round.spare, EdgeFall, 1'b0);
  wait_cycles(3000);
endtask

// one round with the check ending target cycles after the armed bank becomes idle (negative:
// before); pace_window asks for the arming to be within that many cycles of the boundary
task automatic pwr_place_round(input longint target, input longint pace_window,
                               output pwr_round_t round);
  rot_status_t rot;
  int unsigned data;
  longint boundary;
  longint deadline;
  int watch;
  int first_watch;
  longint first_read;
  int unsigned state;

  round.placed = 1'b0;
  power_answer_after(EveryBank, EdgeFall, 1);
  power_silent(EveryBank, EdgeFall, 1'b1);
  wait_any_request(1'b0, cycle, 4 * PwrEdgeSlot, round.spare, round.wake);
  power_silent(EveryBank, EdgeFall, 1'b0);
  if (round.spare < 0) begin
    tb_error("no spare woken for an arming");
    return;
  end
  power_silent(round.spare, EdgeFall, 1'b1);
  read_rot_status(rot);
  round.arming = rot.at;
  round.armed = rot.armed ? rot.armed_bank : -1;
  if (!rot.chosen || rot.chosen_bank != round.spare || round.armed < 0) begin
    tb_error($sformatf("spare %0d woken at %0d, ROT_STATUS armed %0d bank %0d chosen %0d bank %0d",
                       round.spare, round.wake, rot.armed, rot.armed_bank, rot.chosen,
                       rot.chosen_bank));
    pwr_round_skip(round, "no arming");
    return;
  end
  rd(bank_state_reg(round.armed), state);
  round.channel = get_field(state, "PCS_BANK_STATE_OWNER");
  if (bank_role_of(state) != PwrRoleAccumulate) begin
    pwr_round_skip(round, "armed bank not an accumulate bank");
    return;
  end
  boundary = tdc.next_slot[round.channel];
  if (boundary - cycle < 200 || boundary - round.wake > pace_window) begin
    pwr_round_skip(round, "boundary too close or too far");
    return;
  end

  // the packet of the armed bank first in the queue, held at the sink
  wait_until(boundary - 40);
  if (pcs_model_outstanding() != 0 || axis.in_packet || m_axis_tvalid === 1'b1) begin
    pwr_round_skip(round, "another packet in flight");
    return;
  end
  axis.hold_low(1_000_000);
  trace_start(round.armed, 0, 1023);
  wait_until(boundary + 1200);
  rd(bank_state_reg(round.armed), state);
  if (bank_role_of(state) != PwrRoleReadout || m_axis_tvalid !== 1'b1 ||
      int'(m_axis_tid) != round.channel) begin
    trace_stop();
    pwr_round_skip(round, "armed bank's packet not at the head of the stream");
    return;
  end

  // let both go, the earlier one first
  round.offset = PwrEdgeBase + pwr_edge_correction + target;
  if (round.offset >= 0) begin
    @(negedge clk);
    axis.low_until = 0;
    round.released = cycle;
    wait_cycles(round.offset);
    watch = watch_word(round.spare, 1023, cycle);
    first_watch = watch_word(round.spare, 0, cycle);
    power_silent(round.spare, EdgeFall, 1'b0);
  end else begin
    @(negedge clk);
    watch = watch_word(round.spare, 1023, cycle);
    first_watch = watch_word(round.spare, 0, cycle);
    power_silent(round.spare, EdgeFall, 1'b0);
    wait_cycles(-round.offset);
    axis.low_until = 0;
    round.released = cycle;
  end
  wait_pin_ack(round.spare, 1'b0, 200, round.answer);

  // the exchange, from ROT_STATUS read back to back
  deadline = cycle + 6000;
  round.exchange_low = cycle;
  round.exchange_high = -1;
  while (round.exchange_high < 0 && cycle < deadline) begin
    read_rot_status(rot);
    if (rot.armed && rot.armed_bank == round.armed) begin
      round.exchange_low = rot.at;
    end else begin
      round.exchange_high = rot.at;
    end
  end
  wait_cycles(64);
  trace_stop();
  round.check_end = watch_result(watch);
  first_read = watch_result(first_watch);
  if (round.check_end - first_read != 1023) begin
    tb_error($sformatf("wake check of spare %0d read word 0 at %0d and word 1023 at %0d, not one word per cycle",
                       round.spare, first_read, round.check_end));
  end
  round.idle = trace_clear_end(boundary);
  round.placed = round.check_end >= 0 && round.idle >= 0 && round.exchange_high >= 0;
  $display(
      "pwr_edge: bank %0d armed by %0d, spare %0d woken at %0d: sink released at %0d, acknowledge fell at %0d, last check read at %0d, last clear write at %0d (check %0d cycles after), exchange between %0d and %0d",
      round.armed, round.arming, round.spare, round.wake, round.released, round.answer,
      round.check_end, round.idle, round.check_end - round.idle, round.exchange_low,
      round.exchange_high);
  if (!round.placed) begin
    tb_error($sformatf("round with bank %0d and spare %0d: check end %0d, idle %0d, exchange %0d",
                       round.armed, round.spare, round.check_end, round.idle,
                       round.exchange_high));
    return;
  end

  // the exchange follows the later of the two within a few cycles, and the spare took the role
  if (round.exchange_high + PwrReadSlack < (round.check_end > round.idle ? round.check_end : round.idle)) begin
    tb_error($sformatf("exchange by %0d, before the check ended at %0d or the bank was idle at %0d",
                       round.exchange_high, round.check_end, round.idle));
  end
  if (round.exchange_low > (round.check_end > round.idle ? round.check_end : round.idle) + 24) begin
    tb_error($sformatf("bank %0d still armed at %0d, the check ended at %0d and the bank was idle at %0d",
                       round.armed, round.exchange_low, round.check_end, round.idle));
  end
  rd(bank_state_reg(round.spare), data);
  if (bank_role_of(data) != PwrRoleReadout || get_field(data, "PCS_BANK_STATE_OWNER") != round.channel) begin
    tb_error($sformatf("spare %0d did not take bank %0d's place: BANK_STATE 0x%08x", round.spare,
                       round.armed, data));
  end
  if (pwr_request_edges(1'b1, round.wake, cycle, round.spare) != 0) begin
    tb_error($sformatf("chosen spare %0d gated between its wake at %0d and its exchange",
                       round.spare, round.wake));
  end
endtask

task automatic pwr_edge_setup(input int slot = PwrEdgeSlot, input int pace_units = PwrEdgePaceUnits);
  pwr_boot();
  pwr_configure(pwr_ctrl(1'b1, 1'b1), pace_units, 4 * PwrEdgeSlot, slot);
  pwr_wait_tests(2, 400_000);
  pwr_edge_correction = 0;
endtask

// rounds until one lands within tolerance of the target; each round corrects the next
task automatic pwr_edge_case(input longint target, input longint tolerance,
                             input longint pace_window, input string what,
                             output pwr_round_t round);
  for (int attempt = 0; attempt < 12; attempt++) begin
    pwr_place_round(target, pace_window, round);
    if (!round.placed) begin
      continue;
    end
    if ((round.check_end - round.idle) - target <= tolerance &&
        target - (round.check_end - round.idle) <= tolerance) begin
      $display("%s: placed, check ended %0d cycles after the armed bank's last clear write", what,
               round.check_end - round.idle);
      return;
    end
    pwr_edge_correction += target - (round.check_end - round.idle);
  end
  tb_error($sformatf("%s: never placed within %0d cycles of %0d", what, tolerance, target));
  round.placed = 1'b0;
endtask

// the wake check ends just before, then just after, the armed bank becomes idle
task automatic test_pwr_wake_edge();
  pwr_round_t round;
  pwr_edge_setup();
  pwr_edge_case(-6, 4, PwrEdgeSlot, "pwr_wake_edge before", round);
  pwr_edge_case(-20, 8, PwrEdgeSlot, "pwr_wake_edge well before", round);
  pwr_edge_case(6, 4, PwrEdgeSlot, "pwr_wake_edge after", round);
  pwr_edge_case(20, 8, PwrEdgeSlot, "pwr_wake_edge well after", round);
  pwr_finish("pwr_wake_edge");
endtask

// PG-1: the chosen spare waits ready and on while backpressure stalls the exchange and the pace
// runs, and is never gated; then its exchange falls in the cycle in which its gating would be due
task automatic test_pwr_pg1_stall();
  pwr_round_t round;
  pwr_edge_setup();
  pwr_edge_case(-3000, 200, PwrEdgeSlot / 2, "pwr_pg1_stall, stall of 3,000 cycles", round);
  if (round.placed && round.exchange_high >= round.arming + PwrEdgeSlot) begin
    tb_error($sformatf("the pace had expired at %0d before the exchange at %0d",
                       round.arming + PwrEdgeSlot, round.exchange_high));
  end
  // the spare's gating would be due four cycles after it is ready; the offsets of the spare's last
  // check read and the armed bank's last clear write from the decisions are unknown, so a range of
  // placements covers the cycle in which both fall due
  for (longint target = -9; target <= 3; target++) begin
    pwr_edge_case(target, 1, PwrEdgeSlot / 2, $sformatf(
                  "pwr_pg1_stall, check ending %0d cycles from the idle", target), round);
  end
  pwr_finish("pwr_pg1_stall");
endtask
