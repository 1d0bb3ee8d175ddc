// spurious fall of the acknowledge of a retained spare while another spare is left: retired at
// once with an alarm, and the other spare is woken for the next arming
task automatic test_pwr_pg2_fall();
  int unsigned ctrl = pwr_ctrl(1'b1, 1'b1);
  int unsigned errors_now;
  int victim;
  int woken;
  longint at;
  longint wake;
  longint since;
  longint latency;
  bit seen;

  pwr_boot();
  pwr_configure(ctrl, PwrPaceUnits, PwrTimeoutTest, PwrSlot);
  pwr_wait_tests(2, 400_000);
  expect_rotation_goes_on(2, 60_000, "pwr_pg2_fall before the error");
  clear_alarms();

  wait_retained_spare(-1, 100_000, victim, since);
  if (victim < 0) begin
    tb_error("no spare was retained");
    return;
  end
  expect_power_retire(victim, PowerErrFallOff);
  pwr_spurious_fall(victim, at);
  $display("pwr_pg2_fall: spare %0d retained from %0d, acknowledge fell at %0d", victim, since,
           at);
  safety.alarm_latency(at + 2, "synchronized acknowledge fall in retention", latency);
  wait_role(victim, PwrRoleRetired, 1000, seen);
  if (!seen) begin
    tb_error($sformatf("bank %0d not retired after its acknowledge fell", victim));
  end
  expect_power_state(victim, PowerEntering, 1'b1, "pwr_pg2_fall after the spurious fall");
  pwr_check_alarms("pwr_pg2_fall", alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE"));

  // the next wake is of the other spare, and rotation goes on without the lost one
  wait_any_request(1'b0, at + 1, 100_000, woken, wake);
  $display("pwr_pg2_fall: bank %0d woken at %0d", woken, wake);
  if (woken < 0 || woken == victim) begin
    tb_error($sformatf("no other spare woken after bank %0d was lost (bank %0d)", victim, woken));
  end
  expect_rotation_goes_on(4, 100_000, "pwr_pg2_fall with one spare");
  rd(PwrErrorsOffset, errors_now);
  if (errors_now != 1 || !pin_request(victim)) begin
    tb_error($sformatf("PWR_ERRORS %0d, request of bank %0d %b after one spurious fall",
                       errors_now, victim, bank_pwr_req[victim]));
  end
  pwr_check_counts("pwr_pg2_fall", 0, 1);
  pwr_finish("pwr_pg2_fall", 32'h107f);
endtask

// counters of every channel against the model, except the poisoned hits of one channel, which
// random contents decide; those may only exceed the model's count
task automatic check_counters_lost_bank(input int lost_channel);
  string names[7] = '{
      "ACCEPTED",
      "REJ_NOSLOT",
      "REJ_DISABLED",
      "REJ_NOBANK",
      "REJ_RANGE",
      "POISON_HITS",
      "OVERRUNS"
  };
  for (int channel = 0; channel < NumChannels; channel++) begin
    for (int counter = 0; counter < 7; counter++) begin
      int unsigned data;
      longint expected = pcs_model_expect(channel, counter);
      rd(ch_reg(names[counter], channel), data);
      if (channel == lost_channel && counter == ModelPoisonHits) begin
        $display("pwr_pg2_rise: channel %0d CH_POISON_HITS %0d, %0d without the lost bank",
                 channel, data, expected);
        if (longint'(data) < expected || longint'(data) > pcs_model_expect(channel, ModelAccepted)) begin
          tb_error($sformatf("channel %0d CH_POISON_HITS %0d, model %0d without the lost bank",
                             channel, data, expected));
        end
      end else if (longint'(data) != expected) begin
        tb_error($sformatf("channel %0d CH_%s is %0d, model expects %0d", channel, names[counter],
                           data, expected));
      end
    end
  end
endtask

// the fifo against the model, with the errors that the lost bank's random contents produce
task automatic drain_fifo_lost_bank(input int lost_bank, output int popped, output int extra);
  int unsigned head;
  popped = 0;
  extra  = 0;
  forever begin
    int error_class;
    int memory;
    rd(hdr("PCS_FIFO_HEAD_OFFSET"), head);
    if (!get_field(head, "PCS_FIFO_HEAD_VALID", 1)) begin
      break;
    end
    popped++;
    error_class = get_field(head, "PCS_FIFO_HEAD_CLASS");
    memory = get_field(head, "PCS_FIFO_HEAD_MEMORY");
    if (memory == lost_bank && (error_class == hdr("PCS_CLASS_BANK_CE") ||
                                error_class == hdr("PCS_CLASS_BANK_UE"))) begin
      extra++;
    end else if (!pcs_model_report_take(error_class, memory, get_field(head, "PCS_FIFO_HEAD_ADDR"),
                                        get_field(head, "PCS_FIFO_HEAD_SYNDROME"))) begin
      tb_error($sformatf("unexpected fifo report 0x%08x", head));
    end
    wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
    wait_cycles(4);
    if (popped > 64) begin
      tb_error("fifo does not empty");
      break;
    end
  end
endtask

// spurious rise of the acknowledge of an accumulate bank under full traffic: accesses go on,
// packets from the bank are flagged invalid until it leaves service, it is armed at once and
// retired when it leaves
task automatic test_pwr_pg2_rise();
  pwr_arming_t last;
  rot_status_t rot;
  bank_power_t value;
  int unsigned state;
  int unsigned lost;
  int first;
  int second;
  int channel = -1;
  int bank;
  int popped;
  int extra;
  longint at;
  longint rise;
  longint latency;
  longint armed_at = -1;
  longint deadline;
  bit seen;

  pwr_edge_setup();
  pwr_monitor_start(1'b1);
  clear_alarms();

  // no bank armed and the pace running, and a channel far from its boundary
  for (int attempt = 0; attempt < 6 && channel < 0; attempt++) begin
    wait_both_retained(100_000, 3000, first, second, at, last);
    if (first < 0) begin
      tb_error("never two spares retained while the pace ran");
      return;
    end
    for (int index = 0; index < NumChannels && channel < 0; index++) begin
      if (tdc.next_slot[index] - cycle > 2000) begin
        channel = index;
      end
    end
  end
  if (channel < 0) begin
    tb_error("no channel far enough from its boundary");
    return;
  end
  rd(ch_reg("STATE", channel), state);
  bank = get_field(state, "PCS_CH_STATE_BANK");
  pwr_mon_hold = 1'b1;
  expect_power_retire(bank, PowerErrRiseOn);
  power_spurious_at(bank, cycle + 1, -1);
  wait_pin_ack(bank, 1'b1, 100, rise);
  $display("pwr_pg2_rise: acknowledge of channel %0d's accumulate bank %0d rose at %0d", channel,
           bank, rise);
  safety.alarm_latency(rise + 2, "synchronized acknowledge rise in service", latency);

  // armed at once, ahead of the pace
  deadline = cycle + 200;
  do begin
    read_rot_status(rot);
    if (rot.armed && rot.armed_bank == bank) begin
      armed_at = rot.at;
    end
  end while (armed_at < 0 && cycle < deadline);
  $display("pwr_pg2_rise: bank %0d armed by %0d, the pace runs until %0d", bank, armed_at,
           last.lo + pwr_snap.pace);
  if (armed_at < 0 || armed_at >= last.lo + pwr_snap.pace) begin
    tb_error($sformatf("bank %0d not armed at once after its power error", bank));
  end
  read_bank_power(bank, value);
  if (!value.suspect || !value.fault) begin
    tb_error($sformatf("BANK_POWER[%0d] 0x%03x after an acknowledge rose in service", bank,
                       value.raw));
  end

  // retired when it leaves service, not tested
  wait_role(bank, PwrRoleRetired, 4 * PwrEdgeSlot, seen);
  if (!seen) begin
    tb_error($sformatf("suspect bank %0d not retired", bank));
  end
  if (pwr_edge_at(bank, PwrLogRequest, 1'b1, rise) >= 0) begin
    tb_error($sformatf("bank %0d, retired after a power error, was switched off", bank));
  end
  rd(PwrErrorsOffset, lost);
  if (lost != 1) begin
    tb_error($sformatf("PWR_ERRORS %0d after one spurious rise", lost));
  end
  pwr_check_alarms("pwr_pg2_rise", alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE"),
                   alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE") |
                   alarm_bit("PCS_ALARM_NO_SPARE"));
  pwr_mon_quiet(PwrEdgeSlot);
  pwr_mon_hold = 1'b0;
  expect_rotation_goes_on(3, 80_000, "pwr_pg2_rise with one spare");

  pwr_monitor_stop();
  pwr_check_no_loss("pwr_pg2_rise");
  flush();
  check_counters_lost_bank(channel);
  check_class_counts(32'h13fc);
  drain_fifo_lost_bank(bank, popped, extra);
  $display("pwr_pg2_rise: %0d fifo reports, %0d of them errors read from the lost bank", popped,
           extra);
  // the lost bank's errors can fill the fifo, and only then may an expected report be missing
  rd(hdr("PCS_FIFO_LOST_OFFSET"), lost);
  if (pcs_model_report_count() > int'(lost)) begin
    tb_error($sformatf("%0d expected reports never reached the fifo, FIFO_LOST %0d",
                       pcs_model_report_count(), lost));
    pcs_model_report_dump();
  end
  pwr_check_counts("pwr_pg2_rise", 0, 1);
  pwr_check_errors("pwr_pg2_rise");
  pwr_monitor_report("pwr_pg2_rise");
endtask

// power errors of two banks in one cycle: both logged and counted, the alarm within 16 cycles of
// the synchronized change, both spares retired and rotation stopped
task automatic test_pwr_alarm();
  pwr_arming_t last;
  int unsigned data;
  int banks[2];
  longint at[2];
  longint retained;
  longint latency;
  int unsigned heads[$];
  bit seen;

  pwr_edge_setup();
  pwr_monitor_start(1'b1);
  wait_both_retained(200_000, 0, banks[0], banks[1], retained, last);
  if (banks[0] < 0) begin
    tb_error("never two spares retained");
    return;
  end
  pwr_mon_hold = 1'b1;
  clear_alarms();
  foreach (banks[index]) begin
    expect_power_retire(banks[index], PowerErrFallOff);
    power_spurious_at(banks[index], cycle + 2, -1);
  end
  expect_no_spare_report();
  for (int index = 0; index < 2; index++) begin
    wait_pin_ack(banks[index], 1'b0, 100, at[index]);
  end
  $display("pwr_alarm: acknowledges of spares %0d and %0d fell at %0d and %0d", banks[0], banks[1],
           at[0], at[1]);
  if (at[0] < 0 || at[0] != at[1]) begin
    tb_error("the two acknowledges did not fall in one cycle");
  end
  safety.alarm_latency(at[0] + 2, "two synchronized acknowledge falls in one cycle", latency);
  foreach (banks[index]) begin
    wait_role(banks[index], PwrRoleRetired, 1000, seen);
    if (!seen) begin
      tb_error($sformatf("spare %0d not retired after its acknowledge fell", banks[index]));
    end
  end
  rd(err_count_reg(ClassPower), data);
  if (data != 2) begin
    tb_error($sformatf("ERR_COUNT[power] %0d after two power errors", data));
  end
  pwr_check_alarms("pwr_alarm", alarm_bit("PCS_ALARM_POWER") | alarm_bit("PCS_ALARM_RETIRE") |
                   alarm_bit("PCS_ALARM_NO_SPARE"));
  expect_no_spare("pwr_alarm");

  // reported one per cycle, lowest bank first
  take_fifo(heads);
  check_fifo_order(heads, ClassPower, banks[0] < banks[1] ? banks[0] : banks[1],
                   banks[0] < banks[1] ? banks[1] : banks[0], "power errors of one cycle");
  pwr_check_counts("pwr_alarm", 0, 2);
  pwr_finish("pwr_alarm", 32'h107f);
  safety.alarm_summary("pwr_alarm");
endtask
