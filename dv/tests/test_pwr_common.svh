// shared steps of the power gating tests

localparam int PwrSlot = 6000;
localparam int PwrPaceUnits = 4;
localparam int PwrSpareFirst = 2 * NumChannels;
localparam int PwrRoleAccumulate = 0;
localparam int PwrRoleReadout = 1;
localparam int PwrRoleTesting = 2;
localparam int PwrRoleReady = 3;
localparam int PwrRoleRetired = 4;
// slack for register reads, which see a state one to three cycles first_count they complete
localparam int PwrReadSlack = 4;
localparam int PwrCheckCycles = 1030;
localparam int PwrLogRequest = 0;
localparam int PwrLogAck = 1;

typedef struct {
  bit armed;
  int armed_bank;
  bit chosen;
  int chosen_bank;
  bit no_spare;
  int tests_done;
  longint at;
} rot_status_t;

task automatic read_rot_status(output rot_status_t value);
  int unsigned data;
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  value.at = apb.last_done;
  value.armed = get_field(data, "PCS_ROT_STATUS_ARMED", 1);
  value.armed_bank = get_field(data, "PCS_ROT_STATUS_ARMED_BANK");
  value.chosen = get_field(data, "PCS_ROT_STATUS_CHOSEN", 1);
  value.chosen_bank = get_field(data, "PCS_ROT_STATUS_CHOSEN_BANK");
  value.no_spare = get_field(data, "PCS_ROT_STATUS_NO_SPARE", 1);
  value.tests_done = get_field(data, "PCS_ROT_STATUS_TESTS_DONE");
endtask

function automatic int unsigned pwr_ctrl(bit spares, bit retired);
  return (int'(spares) << hdr("PCS_PWR_CTRL_GATE_SPARES_SHIFT")) |
      (int'(retired) << hdr("PCS_PWR_CTRL_GATE_RETIRED_SHIFT"));
endfunction

// age of a bank's last test, as the spare choice and the arming compare it
function automatic int test_age(int done, int seq);
  return (done - seq) & 16'hffff;
endfunction

// request and acknowledge at the pins
function automatic bit pin_request(int bank);
  return bank_pwr_req[bank] === 1'b1;
endfunction

function automatic bit pin_ack(int bank);
  return bank_pwr_ack[bank] === 1'b1;
endfunction

// cycle of the first request or acknowledge edge of a bank to value at or after from, -1 if none
function automatic longint pwr_edge_at(int bank, int kind, bit value, longint from);
  foreach (power.edges[index]) begin
    if (power.edges[index].bank == bank && power.edges[index].kind == kind &&
        power.edges[index].value == value && power.edges[index].at >= from) begin
      return power.edges[index].at;
    end
  end
  return -1;
endfunction

// request edges of every bank in a window
function automatic int pwr_request_edges(bit value, longint from, longint to, int bank = -1);
  int count = 0;
  foreach (power.edges[index]) begin
    if (power.edges[index].kind == PwrLogRequest && power.edges[index].value == value &&
        power.edges[index].at >= from && power.edges[index].at <= to &&
        (bank < 0 || power.edges[index].bank == bank)) begin
      count++;
    end
  end
  return count;
endfunction

// pin request of a bank until it has the value, watched every cycle; the cycle of the change
task automatic wait_pin_request(input int bank, input bit value, input longint limit,
                                output longint at);
  longint deadline = cycle + limit;
  at = -1;
  while (cycle < deadline) begin
    // the request is a flop output, so the cycle in which it is first seen is its edge
    if (pin_request(bank) == value) begin
      at = cycle;
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic wait_pin_ack(input int bank, input bit value, input longint limit,
                            output longint at);
  longint deadline = cycle + limit;
  at = -1;
  while (cycle < deadline) begin
    if (pin_ack(bank) == value) begin
      at = power.last_ack_edge[bank];
      return;
    end
    wait_cycles(1);
  end
endtask

// boot with every power knob at its default, and the pin statistics counted from reset
task automatic pwr_boot();
  init_roles();
  pcs_model_power_track(1);
  pwr_count_pins();
  @(negedge clk);
  power_defaults();
  power_clear_stats();
  reset_and_init();
endtask

// every channel takes an event in every cycle, with same-word bursts and a burst first_count each
// boundary; slots of the given length, channels out of phase
task automatic pwr_full_traffic(input int slot, input int jitter = 0);
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    tdc.peak_word[channel] = channel % 2 ? -1 : $urandom_range(200, 20);
    tdc.peak_spread[channel] = 6;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, slot, 1'b0, jitter);
endtask

// the short march, 1,024-bin slots and the power registers, all committed together; the values
// are in force at channel 0's first boundary
task automatic pwr_configure(input int unsigned ctrl, input int unsigned pace,
                             input int unsigned timeout, input int slot, input int jitter = 0);
  int unsigned data;
  bit applied;
  program_short_march();
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(1'b1, hdr("PCS_LENGTH_1024")));
  end
  commit_power(ctrl, pace, timeout);
  pwr_full_traffic(slot, jitter);
  wait_global_applied(3 * slot, applied);
  read_active_power_ctrl(data);
  if (data != ctrl) begin
    tb_error($sformatf("ACTIVE_PWR_CTRL 0x%0x after the commit, 0x%0x expected", data, ctrl));
  end
endtask

// new power values committed on channel 0 alone, in force at its next boundary
task automatic pwr_commit_live(input int unsigned ctrl, input int unsigned pace,
                               input int unsigned timeout, output longint landed);
  int unsigned data;
  bit applied;
  commit_power(ctrl, pace, timeout, 1);
  wait_global_applied(4 * PwrSlot, applied);
  landed = apb.last_done;
  read_active_power_ctrl(data);
  if (data != ctrl) begin
    tb_error($sformatf("ACTIVE_PWR_CTRL 0x%0x after the commit, 0x%0x expected", data, ctrl));
  end
endtask

// the first tests of the two spares, which run the reset program because they start at boot
task automatic pwr_wait_tests(input int count, input longint limit);
  int done;
  longint deadline = cycle + limit;
  do begin
    wait_cycles(1000);
    tests_done(done);
  end while (done < count && cycle < deadline);
  if (done < count) begin
    tb_error($sformatf("only %0d bank tests passed by %0d", done, cycle));
  end
endtask

// banks in a role
task automatic banks_in_role(input int wanted, output int banks[$]);
  int unsigned data;
  banks.delete();
  for (int bank = 0; bank < NumBanks; bank++) begin
    rd(bank_state_reg(bank), data);
    if (bank_role_of(data) == wanted) begin
      banks.push_back(bank);
    end
  end
endtask

// the bank of the chosen spare once one is chosen, with the cycle the choice was first seen
task automatic wait_choice(input longint limit, output int bank, output longint seen);
  rot_status_t rot;
  longint deadline = cycle + limit;
  bank = -1;
  seen = -1;
  do begin
    read_rot_status(rot);
    if (rot.chosen) begin
      bank = rot.chosen_bank;
      seen = rot.at;
    end
  end while (bank < 0 && cycle < deadline);
endtask

// a spare in retention: ready, request and acknowledge high
task automatic wait_retained(input int bank, input longint limit, output bit reached);
  longint deadline = cycle + limit;
  reached = 1'b0;
  while (!reached && cycle < deadline) begin
    reached = power.pin_state(bank) == PowerOff && bank_pwr_ret[bank] === 1'b1;
    if (!reached) begin
      wait_cycles(1);
    end
  end
endtask

// counters against the pins: one count per request edge
task automatic pwr_check_counts(input string what, input int wake_fails = -1,
                                input int errors = -1);
  int unsigned gatings;
  int unsigned wakes;
  int unsigned fails;
  int unsigned power_errors;
  int pin_gatings = pwr_pin_rises;
  int pin_wakes = pwr_pin_falls;
  read_power_counts(gatings, wakes, fails, power_errors);
  $display("%s: PWR_GATINGS %0d PWR_WAKES %0d PWR_WAKE_FAILS %0d PWR_ERRORS %0d, pins %0d rises %0d falls",
           what, gatings, wakes, fails, power_errors, pin_gatings, pin_wakes);
  if (gatings != pin_gatings || wakes != pin_wakes) begin
    tb_error($sformatf(
             "%s: PWR_GATINGS %0d and PWR_WAKES %0d, the pins show %0d rising and %0d falling requests",
             what,
             gatings,
             wakes,
             pin_gatings,
             pin_wakes
             ));
  end
  if (wake_fails >= 0 && fails != wake_fails) begin
    tb_error($sformatf("%s: PWR_WAKE_FAILS %0d, expected %0d", what, fails, wake_fails));
  end
  if (errors >= 0 && power_errors != errors) begin
    tb_error($sformatf("%s: PWR_ERRORS %0d, expected %0d", what, power_errors, errors));
  end
endtask

// no accept cycle lost: nothing rejected for want of a bank, no slot dropped
task automatic pwr_check_no_loss(input string what);
  for (int channel = 0; channel < NumChannels; channel++) begin
    int unsigned nobank;
    int unsigned overruns;
    rd(ch_reg("REJ_NOBANK", channel), nobank);
    rd(ch_reg("OVERRUNS", channel), overruns);
    if (nobank != 0 || overruns != 0) begin
      tb_error($sformatf("%s: channel %0d lost accept cycles: %0d events without a bank, %0d overruns",
                         what, channel, nobank, overruns));
    end
  end
endtask

// ALARM_STATUS holds exactly the expected bits among those of the mask
task automatic pwr_check_alarms(input string what, input int unsigned expected,
                                input int unsigned mask = 32'h1ff);
  int unsigned data;
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("%s: ALARM_STATUS 0x%03x", what, data);
  if ((data & mask) != (expected & mask)) begin
    tb_error($sformatf("%s: ALARM_STATUS 0x%03x, expected 0x%03x in the bits 0x%03x", what, data,
                       expected, mask));
  end
endtask

function automatic int unsigned alarm_bit(string name);
  return 1 << hdr(name);
endfunction

task automatic expect_power_state(input int bank, input int state, input bit fault,
                                  input string what);
  bank_power_t value;
  read_bank_power(bank, value);
  $display("%s: BANK_POWER[%0d] 0x%03x: state %0d retention %0d fault %0d suspect %0d chosen %0d waking %0d want %0d",
           what, bank, value.raw, value.state, value.retention, value.fault, value.suspect,
           value.chosen, value.waking, value.want);
  if (value.state != state || value.fault != fault) begin
    tb_error($sformatf("%s: BANK_POWER[%0d] shows state %0d fault %0d, expected state %0d fault %0d",
                       what, bank, value.state, value.fault, state, fault));
  end
endtask

// end of a test with traffic: every packet, the counters, the reports and the pins
task automatic pwr_finish(input string what, input int unsigned classes = 32'h13ff);
  int popped;
  stop_sampler();
  pwr_monitor_stop();
  // before the last boundaries of the flush, which come as soon as the readout allows
  pwr_check_no_loss(what);
  flush();
  check_counters();
  check_class_counts(classes);
  drain_fifo(popped);
  pwr_check_counts(what);
  pwr_check_errors(what);
  power_report(what);
  pwr_monitor_report(what);
  $display("%s: %0d fifo reports matched the model", what, popped);
endtask

// a bank in retention, without a power error, other than the excluded one
task automatic wait_retained_spare(input int exclude, input longint limit, output int bank,
                                   output longint since);
  longint deadline = cycle + limit;
  bank  = -1;
  since = -1;
  while (bank < 0 && cycle < deadline) begin
    for (int index = 0; index < NumBanks && bank < 0; index++) begin
      if (index != exclude && power.pin_state(index) == PowerOff && bank_pwr_ret[index] === 1'b1) begin
        bank  = index;
        since = power.last_ack_edge[index];
      end
    end
    if (bank < 0) begin
      wait_cycles(1);
    end
  end
endtask

// the first request edge to value after from on any bank
task automatic wait_any_request(input bit value, input longint from, input longint limit,
                                output int bank, output longint at);
  longint deadline = cycle + limit;
  int next = 0;
  bank = -1;
  at   = -1;
  while (bank < 0 && cycle < deadline) begin
    for (; next < power.edges.size() && bank < 0; next++) begin
      if (power.edges[next].kind == PwrLogRequest && power.edges[next].value == value &&
          power.edges[next].at >= from) begin
        bank = power.edges[next].bank;
        at   = power.edges[next].at;
      end
    end
    if (bank < 0) begin
      wait_cycles(1);
    end
  end
endtask

// a power error that the specification calls for, with the reports of a runtime error (power,
// then retire); the model, which follows the pins, expects the same reports, merges them with
// these and must agree on the reason. The boot model gives the reports of an error at boot.
typedef struct {
  int bank;
  int reason;
} pwr_error_t;
pwr_error_t pwr_expected_errors[$];

function automatic void expect_power_retire(input int bank, input int reason);
  pwr_error_t entry;
  entry.bank = bank;
  entry.reason = reason;
  pwr_expected_errors.push_back(entry);
  if (reason != PowerErrBoot) begin
    expect_power_error(bank, reason);
    pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), bank, 0, -1);
  end
endfunction

function automatic void expect_no_spare_report();
  pcs_model_expect_report(hdr("PCS_CLASS_NO_SPARE"), 0, 0, -1);
endfunction

task automatic pwr_check_errors(input string what);
  foreach (pwr_expected_errors[index]) begin
    int bank = pwr_expected_errors[index].bank;
    int reason = pcs_model_power_error_reason(bank);
    if (reason != pwr_expected_errors[index].reason) begin
      tb_error($sformatf("%s: the model gives bank %0d power error reason %0d, expected %0d", what,
                         bank, reason, pwr_expected_errors[index].reason));
    end
  end
endtask

// request edges at the pins since the last reset, for the counter registers
bit pwr_count_on;
int pwr_pin_rises;
int pwr_pin_falls;
task automatic pwr_count_pins();
  if (pwr_count_on) begin
    return;
  end
  pwr_count_on = 1'b1;
  fork
    begin
      logic [NumBanks-1:0] last_req = '0;
      forever begin
        @(posedge clk);
        if (rst_n !== 1'b1) begin
          pwr_pin_rises = 0;
          pwr_pin_falls = 0;
        end else if (bank_pwr_req !== last_req) begin
          for (int bank = 0; bank < NumBanks; bank++) begin
            pwr_pin_rises += bank_pwr_req[bank] === 1'b1 && last_req[bank] === 1'b0;
            pwr_pin_falls += bank_pwr_req[bank] === 1'b0 && last_req[bank] === 1'b1;
          end
        end
        last_req = bank_pwr_req;
      end
    end
  join_none
endtask

// rotation goes on: tests keep passing
task automatic expect_rotation_goes_on(input int tests, input longint limit, input string what);
  int first_count;
  int now;
  longint deadline = cycle + limit;
  tests_done(first_count);
  do begin
    wait_cycles(1000);
    tests_done(now);
  end while (now < first_count + tests && cycle < deadline);
  $display("%s: %0d more tests passed by %0d", what, now - first_count, cycle);
  if (now < first_count + tests) begin
    tb_error($sformatf("%s: rotation stalled, %0d tests passed in %0d cycles", what, now - first_count,
                       limit));
  end
endtask

// rotation stopped for want of a spare: the status bits, and no test passes any more
task automatic expect_no_spare(input string what);
  int unsigned data;
  int first_count;
  int now;
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (!get_field(data, "PCS_STATUS_NO_SPARE", 1)) begin
    tb_error($sformatf("%s: STATUS 0x%08x without no_spare", what, data));
  end
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  if (!get_field(data, "PCS_ROT_STATUS_NO_SPARE", 1)) begin
    tb_error($sformatf("%s: ROT_STATUS 0x%08x without no_spare", what, data));
  end
  tests_done(first_count);
  wait_cycles(12_000);
  tests_done(now);
  if (now != first_count) begin
    tb_error($sformatf("%s: %0d tests passed with no spare left", what, now - first_count));
  end
endtask
