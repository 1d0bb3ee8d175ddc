localparam int PwrLongPaceSlot = 24_000;

// PG-4: an arming for an uncorrectable error wakes the first-finished retained spare at once, and
// spares woken because gating was turned off wait for the pace

// both spares retained together while the pace runs with at least margin cycles left; the cycle of
// the second one's acknowledge, and the last arming. With placed, that arming must have been seen in
// ROT_STATUS, since one found only from its exchange is placed no closer than a monitor sweep.
task automatic wait_both_retained(input longint limit, input longint margin, output int first,
                                  output int second, output longint at,
                                  output pwr_arming_t last, input bit placed = 1'b0);
  longint deadline = cycle + limit;
  first  = -1;
  second = -1;
  at = -1;
  while (cycle < deadline) begin
    int found[$];
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (power.pin_state(bank) == PowerOff && bank_pwr_ret[bank] === 1'b1 &&
          pwr_snap.valid && !pwr_snap.power[bank].fault) begin
        found.push_back(bank);
      end
    end
    last = pwr_last_arming();
    if (found.size() == NumSpares && last.bank >= 0 && (last.seen || !placed) &&
        pwr_snap.pace > 0 && cycle + margin < last.lo + pwr_snap.pace) begin
      first  = found[0];
      second = found[1];
      at = power.last_ack_edge[first] > power.last_ack_edge[second] ?
          power.last_ack_edge[first] : power.last_ack_edge[second];
      return;
    end
    wait_cycles(4);
  end
endtask

// the retained spare whose test passed first
task automatic first_finished(input int first, input int second, output int bank);
  int unsigned state;
  rot_status_t rot;
  int age[2];
  int banks[2] = '{first, second};
  read_rot_status(rot);
  for (int index = 0; index < 2; index++) begin
    rd(bank_state_reg(banks[index]), state);
    age[index] = test_age(rot.tests_done, get_field(state, "PCS_BANK_STATE_TEST_SEQ"));
  end
  bank = age[1] > age[0] || (age[1] == age[0] && second < first) ? second : first;
endtask

// one look for an arming after both spares are woken and checked. ROT_STATUS shows an arming while
// its bank waits, but an idle armed bank is exchanged in its first armed cycle, which leaves only
// the spare that the exchange put in service.
task automatic pg4_arming_look(input int banks[2], output bit armed, output bit exchanged,
                               output int bank, output longint at);
  rot_status_t rot;
  int unsigned state;
  read_rot_status(rot);
  armed = rot.armed;
  exchanged = 1'b0;
  bank = rot.armed_bank;
  at = rot.at;
  for (int index = 0; index < 2 && !armed; index++) begin
    rd(bank_state_reg(banks[index]), state);
    at = apb.last_done;
    if (bank_role_of(state) <= PwrRoleReadout) begin
      armed = 1'b1;
      exchanged = 1'b1;
      bank = banks[index];
    end
  end
endtask

function automatic string pg4_arming_source(bit exchanged);
  if (exchanged) begin
    return "spare in service";
  end
  return "armed bank";
endfunction

task automatic test_pwr_pg4_ue();
  rot_status_t rot;
  pwr_arming_t last;
  int first;
  int second;
  int expected;
  int woken;
  int channel = -1;
  int bank;
  int word = 100;
  int unsigned state;
  longint mask;
  longint at;
  longint event_at;
  longint wake;
  bit seen;

  pwr_edge_setup();
  pwr_monitor_start(1'b1);
  for (int attempt = 0; attempt < 6 && channel < 0; attempt++) begin
    wait_both_retained(100_000, 3000, first, second, at, last, 1'b1);
    if (first < 0) begin
      tb_error("never two spares retained while the pace ran");
      return;
    end
    // a channel whose boundary is far enough away for the error to hit its accumulate bank
    for (int index = 0; index < NumChannels && channel < 0; index++) begin
      if (tdc.next_slot[index] - cycle > 600) begin
        channel = index;
      end
    end
  end
  if (channel < 0) begin
    tb_error("no channel far enough from its boundary");
    return;
  end
  first_finished(first, second, expected);
  rd(ch_reg("STATE", channel), state);
  bank = get_field(state, "PCS_CH_STATE_BANK");

  // an uncorrectable error in channel's accumulate bank, met by one event
  pwr_mon_hold = 1'b1;
  tdc.avoid_word[channel] = word;
  wait_cycles(40);
  mask = two_bit_mask();
  pcs_sram_fault_pkg::sram_flip(bank, word, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_hist_flip(channel, word, mask, cycle));
  event_at = cycle + 4;
  tdc.schedule_event(event_at, channel, 4 * word + 1);
  $display("pwr_pg4_ue: spares %0d and %0d retained by %0d, last arming by %0d, pace %0d; error in bank %0d word %0d hit at %0d",
           first, second, at, last.hi, pwr_snap.pace, bank, word, event_at);

  // the suspect bank armed and the first-finished spare woken at once
  wait_any_request(1'b0, event_at, 400, woken, wake);
  read_rot_status(rot);
  $display("pwr_pg4_ue: bank %0d woken at %0d, %0d cycles after the error; ROT_STATUS armed %0d bank %0d chosen %0d",
           woken, wake, wake - event_at, rot.armed, rot.armed_bank, rot.chosen_bank);
  if (woken != expected) begin
    tb_error($sformatf("bank %0d woken for the suspect bank, the first-finished spare is %0d",
                       woken, expected));
  end
  if (!rot.armed || rot.armed_bank != bank) begin
    tb_error($sformatf("ROT_STATUS shows armed %0d bank %0d, the suspect bank %0d not armed",
                       rot.armed, rot.armed_bank, bank));
  end
  if (wake >= last.lo + pwr_snap.pace) begin
    tb_error("the wake came when the pace had expired, not at once");
  end
  if (pwr_request_edges(1'b0, event_at, cycle + 1000, expected == first ? second : first) != 0) begin
    tb_error("the other retained spare was woken too");
  end
  pwr_mon_quiet(PwrEdgeSlot);
  pwr_mon_hold = 1'b0;

  // the suspect bank goes to testing after its boundary and passes
  wait_role(bank, PwrRoleTesting, 3 * PwrEdgeSlot, seen);
  if (!seen) begin
    tb_error($sformatf("suspect bank %0d never left service", bank));
  end
  wait_test_end(bank, 20_000, state);
  if (get_field(state, "PCS_BANK_STATE_SUSPECT", 1)) begin
    tb_error($sformatf("bank %0d still suspect after its test", bank));
  end
  tdc.avoid_word[channel] = -1;
  pwr_finish("pwr_pg4_ue");
endtask

task automatic test_pwr_pg4_off();
  pwr_arming_t last;
  int first;
  int second;
  longint at;
  longint landing = -1;
  longint wake[2];
  longint expiry;
  longint deadline;
  int banks[2];
  int mask_channel;
  bit armed;
  bit exchanged;
  int armed_bank;
  longint armed_at;
  longint clear_at = -1;

  // a pace of two slots of 12,000 cycles leaves room between the exchange and the expiry
  pwr_edge_setup(PwrLongPaceSlot, PwrLongPaceSlot / PaceUnit + 1);
  pwr_monitor_start(1'b1);

  // two spares retained, and a channel's next boundary early enough in the pace for the wake
  // checks to end before it expires; a commit on that channel alone lands there
  for (int attempt = 0; attempt < 8 && landing < 0; attempt++) begin
    wait_both_retained(200_000, 4000, first, second, at, last, 1'b1);
    if (first < 0) begin
      tb_error("never two spares retained while the pace ran");
      return;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (tdc.next_slot[channel] - cycle > 100 &&
          tdc.next_slot[channel] + 2500 < last.lo + pwr_snap.pace &&
          (landing < 0 || tdc.next_slot[channel] < landing)) begin
        landing = tdc.next_slot[channel];
        mask_channel = channel;
      end
    end
    if (landing < 0) begin
      wait_cycles(PwrLongPaceSlot / 4);
    end
  end
  if (landing < 0) begin
    tb_error("no boundary fell early enough in the pace");
    return;
  end
  expiry = last.lo + pwr_snap.pace;
  banks = '{first, second};
  pwr_mon_hold = 1'b1;
  commit_power(pwr_ctrl(1'b0, 1'b1), PwrLongPaceSlot / PaceUnit + 1, 4 * PwrEdgeSlot,
               1 << mask_channel);
  wait_until(landing);
  pwr_mon_gate = 1'b0;
  wait_cycles(3000);
  $display("pwr_pg4_off: spares %0d and %0d retained, gating off at channel 0's boundary %0d, last arming by %0d, pace expires at %0d",
           first, second, landing, last.hi, expiry);

  // both woken at once and checked
  for (int index = 0; index < 2; index++) begin
    wake[index] = pwr_edge_at(banks[index], PwrLogRequest, 1'b0, landing - 4);
    $display("pwr_pg4_off: spare %0d woken at %0d", banks[index], wake[index]);
    if (wake[index] < 0 || wake[index] > landing + PwrDecideSlack) begin
      tb_error($sformatf("spare %0d not woken when gating was turned off at %0d", banks[index],
                         landing));
    end
    if (reads[banks[index]] - pwr_wake_reads[banks[index]] < 1024) begin
      tb_error($sformatf("spare %0d woken without its check", banks[index]));
    end
  end

  // no arming until the pace expires, then one; it lies after the last look that found none
  deadline = expiry - PwrReadSlack;
  armed = 1'b0;
  while (cycle < deadline && !armed) begin
    pg4_arming_look(banks, armed, exchanged, armed_bank, armed_at);
    if (!armed) begin
      clear_at = armed_at;
    end else if (armed_at < deadline) begin
      tb_error($sformatf("arming seen by %0d (%s %0d), the pace runs until %0d", armed_at,
                         pg4_arming_source(exchanged), armed_bank, expiry));
    end
  end
  deadline = expiry + 400;
  while (!armed && cycle < deadline) begin
    pg4_arming_look(banks, armed, exchanged, armed_bank, armed_at);
    if (!armed) begin
      clear_at = armed_at;
    end
  end
  $display("pwr_pg4_off: armed %0d (%s %0d) after %0d and by %0d, the pace expired at %0d", armed,
           pg4_arming_source(exchanged), armed_bank, clear_at - PwrReadSlack, armed_at, expiry);
  if (!armed || armed_at - PwrReadSlack > deadline) begin
    tb_error($sformatf("no arming by %0d, the pace expired at %0d", deadline, expiry));
  end
  if (pwr_request_edges(1'b1, landing, cycle) != 0) begin
    tb_error("a spare gated after gating was turned off");
  end
  pwr_mon_quiet(PwrLongPaceSlot);
  pwr_mon_hold = 1'b0;
  wait_cycles(2 * PwrLongPaceSlot);
  pwr_finish("pwr_pg4_off");
endtask
