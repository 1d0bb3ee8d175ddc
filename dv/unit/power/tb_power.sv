module tb_power;
  import pcs_pkg::*;

  localparam int NumBanks = 34;
  localparam int BootWindow = 1024;
  localparam int TimeoutFloor = 16;
  // the logger takes up to four of the sixteen cycles from cause to fault_o
  localparam int AlarmBudget = 12;
  localparam int ReportBound = NumBanks + 4;
  localparam int CountLag = 4;
  localparam int ErrorLimit = 40;
  localparam longint CycleLimit = 600_000;
  localparam longint unsigned CountMax = 64'hffff_ffff;

  typedef struct {
    int bank;
    int reason;
    longint cycle;
  } report_t;

  logic clk = 1'b0;
  logic rst_n;
  longint now = 0;
  int errors = 0;
  longint checks = 0;
  string case_name = "start";

  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("mismatch at cycle %0d, %s: %s", now, case_name, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_power: %0d mismatches", errors);
      $fatal(1, "tb_power stopped");
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // device under test
  pcs_cfg_if cfg ();
  pcs_power_if #(.NumBanks(NumBanks)) power ();
  pcs_err_if err ();

  logic [NumBanks-1:0] req;
  logic [NumBanks-1:0] ret;
  logic [NumBanks-1:0] ack;
  logic alarm;
  logic ack_pin[NumBanks];
  power_want_e want[NumBanks];
  logic [PowerTimeoutWidth-1:0] timeout_cfg;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      ack[bank] = ack_pin[bank];
      power.want[bank] = want[bank];
    end
  end

  assign cfg.power_timeout = timeout_cfg;

  pcs_power #(
      .NumBanks(NumBanks)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg           (cfg),
      .power         (power),
      .bank_pwr_req_o(req),
      .bank_pwr_ret_o(ret),
      .bank_pwr_ack_i(ack),
      .err           (err),
      .alarm_o       (alarm)
  );

  // power controller model: each bank's acknowledge follows the request it sees at a clock
  // edge after a random number of edges, and changes between edges; a change that it has
  // taken up is finished even when the request goes back, as after a reset
  int rise_min[NumBanks];
  int rise_max[NumBanks];
  int fall_min[NumBanks];
  int fall_max[NumBanks];
  bit silent  [NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_ack
    initial begin
      int wait_edges;
      wait_edges = -1;
      ack_pin[bank] = 1'b0;
      forever begin
        @(posedge clk);
        if (silent[bank]) begin
          wait_edges = -1;
        end else if (wait_edges < 0 && ack_pin[bank] != req[bank]) begin
          wait_edges = ack_pin[bank] ? $urandom_range(fall_max[bank], fall_min[bank]) :
              $urandom_range(rise_max[bank], rise_min[bank]);
        end
        if (wait_edges == 0) begin
          wait_edges = -1;
          #($urandom_range(9, 1));
          ack_pin[bank] = !ack_pin[bank];
        end else if (wait_edges > 0) begin
          wait_edges--;
        end
      end
    end
  end

  // reference model from the specification, stepped at every clock edge from the inputs
  // of the cycle that ends there; its fields hold the values of the cycle that follows
  bit m_valid = 0;
  bit m_meta[NumBanks];
  bit m_sync[NumBanks];
  bit m_ack_prev[NumBanks];
  bit m_req[NumBanks];
  bit m_req_prev[NumBanks];
  bit m_ret[NumBanks];
  bit m_fault[NumBanks];
  bit m_dead[NumBanks];
  longint m_edge[NumBanks];
  int m_limit[NumBanks];
  longint m_run_start[NumBanks];
  int m_rises[NumBanks];
  power_state_e m_state[NumBanks];
  bit m_on[NumBanks];
  bit m_boot_done;
  longint m_reset_end;
  longint m_boot_end;
  longint unsigned m_gatings;
  longint unsigned m_wakes;
  longint unsigned m_errors;
  longint unsigned m_count_history[3][CountLag];

  // errors awaiting their report, and errors whose alarm has not been seen
  report_t outstanding[$];
  report_t alarm_watch[$];
  report_t seen_reports[$];
  longint last_report = -100;
  int alarm_latency_max = 0;
  int report_latency_max = 0;
  int reports_total = 0;
  int reports_by_reason[8];

  function automatic power_state_e state_code(bit request, bit acknowledge);
    if (!request && !acknowledge) return PowerOn;
    if (request && !acknowledge) return PowerEntering;
    if (request && acknowledge) return PowerOff;
    return PowerLeaving;
  endfunction

  function automatic longint unsigned saturate(longint unsigned value);
    return (value > CountMax) ? CountMax : value;
  endfunction

  function automatic void model_error(int bank, check_t reason, longint cycle);
    report_t entry;
    entry.bank   = bank;
    entry.reason = int'(reason);
    entry.cycle  = cycle;
    outstanding.push_back(entry);
    alarm_watch.push_back(entry);
    m_fault[bank] = 1;
    m_errors = saturate(m_errors + 1);
  endfunction

  function automatic void model_reset(longint first_cycle);
    for (int bank = 0; bank < NumBanks; bank++) begin
      m_meta[bank] = 0;
      m_sync[bank] = 0;
      m_ack_prev[bank] = 0;
      m_req[bank] = 0;
      m_req_prev[bank] = 0;
      m_ret[bank] = 0;
      m_fault[bank] = 0;
      m_dead[bank] = 0;
      m_edge[bank] = first_cycle;
      m_limit[bank] = 0;
      m_run_start[bank] = first_cycle;
      m_rises[bank] = 0;
      m_state[bank] = PowerOn;
      m_on[bank] = 1;
    end
    m_boot_done = 0;
    m_reset_end = first_cycle;
    m_boot_end = -1;
    m_gatings = 0;
    m_wakes = 0;
    m_errors = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int age = 0; age < CountLag; age++) m_count_history[kind][age] = 0;
    end
    outstanding.delete();
    alarm_watch.delete();
    m_valid = 1;
  endfunction

  function automatic void model_step(longint cycle);
    bit ready_all;
    bit req_next  [NumBanks];
    int limit;

    limit = (int'(timeout_cfg) < TimeoutFloor) ? TimeoutFloor : int'(timeout_cfg);
    ready_all = 1;

    // errors seen in this cycle
    for (int bank = 0; bank < NumBanks; bank++) begin
      bit change;
      longint run_length;
      change = (m_sync[bank] != m_ack_prev[bank]);
      if (change) m_run_start[bank] = cycle;
      run_length = cycle - m_run_start[bank] + 1;
      if (!m_fault[bank]) begin
        if (!m_boot_done) begin
          if ((change && m_sync[bank] && m_rises[bank] > 0) ||
              (m_sync[bank] && run_length >= BootWindow)) begin
            model_error(bank, PowerErrBoot, cycle);
            m_dead[bank] = 1;
          end
          if (change && m_sync[bank]) m_rises[bank]++;
        end else if (change && m_ack_prev[bank] == m_req_prev[bank]) begin
          model_error(bank, m_sync[bank] ? PowerErrRiseOn : PowerErrFallOff, cycle);
        end else if (m_sync[bank] != m_req[bank] && cycle - m_edge[bank] >= m_limit[bank]) begin
          model_error(bank, m_req[bank] ? PowerErrTimeoutEnter : PowerErrTimeoutLeave, cycle);
        end
      end
      if (!m_fault[bank] && !(!m_sync[bank] && run_length >= BootWindow)) ready_all = 0;
    end

    // requests, only after the boot phase, once settled and without an error
    for (int bank = 0; bank < NumBanks; bank++) begin
      req_next[bank] = m_req[bank];
      if (m_boot_done && !m_fault[bank] && m_sync[bank] == m_req[bank]) begin
        if (!m_req[bank] && want[bank] != WantOn) begin
          req_next[bank] = 1;
          m_ret[bank] = (want[bank] == WantRetain);
          m_gatings = saturate(m_gatings + 1);
          m_edge[bank] = cycle + 1;
          m_limit[bank] = limit;
        end else if (m_req[bank] && want[bank] == WantOn) begin
          req_next[bank] = 0;
          m_wakes = saturate(m_wakes + 1);
          m_edge[bank] = cycle + 1;
          m_limit[bank] = limit;
        end
      end
    end

    // registers
    for (int bank = 0; bank < NumBanks; bank++) begin
      m_req_prev[bank] = m_req[bank];
      m_req[bank] = req_next[bank];
      m_ack_prev[bank] = m_sync[bank];
      m_sync[bank] = m_meta[bank];
      m_meta[bank] = ack_pin[bank];
      m_state[bank] = state_code(m_req[bank], m_ack_prev[bank]);
      m_on[bank] = (m_state[bank] == PowerOn) && !m_fault[bank];
    end
    if (!m_boot_done && ready_all) begin
      m_boot_done = 1;
      m_boot_end  = cycle + 1;
    end
    for (int kind = 0; kind < 3; kind++) begin
      for (int age = CountLag - 1; age > 0; age--) begin
        m_count_history[kind][age] = m_count_history[kind][age-1];
      end
    end
    m_count_history[0][0] = m_gatings;
    m_count_history[1][0] = m_wakes;
    m_count_history[2][0] = m_errors;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset(now + 1);
    end else if (m_valid) begin
      model_step(now);
    end
    now <= now + 1;
  end

  // comparison in the middle of every cycle
  function automatic void compare_counter(string name, int kind, logic [31:0] actual);
    longint unsigned oldest;
    longint unsigned newest;
    newest = m_count_history[kind][0];
    oldest = m_count_history[kind][CountLag-1];
    checks++;
    if (actual < oldest || actual > newest) begin
      fail($sformatf("%s is %0d, expected between %0d and %0d", name, actual, oldest, newest));
    end
  endfunction

  function automatic void compare();
    for (int bank = 0; bank < NumBanks; bank++) begin
      checks++;
      if (req[bank] !== m_req[bank] || ret[bank] !== m_ret[bank] ||
          power.ret[bank] !== m_ret[bank]) begin
        fail($sformatf(
             "bank %0d request %b mode %b (view %b), expected %b %b",
             bank,
             req[bank],
             ret[bank],
             power.ret[bank],
             m_req[bank],
             m_ret[bank]
             ));
      end
      checks++;
      if (power.state[bank] !== m_state[bank] || power.on[bank] !== m_on[bank] ||
          power.fault[bank] !== m_fault[bank] || power.boot_dead[bank] !== m_dead[bank]) begin
        fail($sformatf(
             "bank %0d state %0d on %b fault %b dead %b, expected %0d %b %b %b",
             bank,
             power.state[bank],
             power.on[bank],
             power.fault[bank],
             power.boot_dead[bank],
             m_state[bank],
             m_on[bank],
             m_fault[bank],
             m_dead[bank]
             ));
      end
    end
    checks++;
    if (power.boot_done !== m_boot_done) begin
      fail($sformatf("boot_done %b, expected %b", power.boot_done, m_boot_done));
    end
    compare_counter("gatings", 0, power.gatings);
    compare_counter("wakes", 1, power.wakes);
    compare_counter("errors", 2, power.errors);
  endfunction

  // reports and alarm against the errors of the model
  function automatic void check_reports();
    bit found;
    bit alarm_due;
    bit pending_old;

    if (err.valid === 1'b1) begin
      reports_total++;
      checks++;
      if (err.err_class !== ErrPower || err.addr !== '0) begin
        fail($sformatf("report class %0d address %0h", err.err_class, err.addr));
      end
      found = 0;
      for (int index = 0; index < outstanding.size(); index++) begin
        if (outstanding[index].bank == int'(err.mem) &&
            outstanding[index].reason == int'(err.syndrome)) begin
          if (now - outstanding[index].cycle > report_latency_max) begin
            report_latency_max = int'(now - outstanding[index].cycle);
          end
          seen_reports.push_back(outstanding[index]);
          reports_by_reason[outstanding[index].reason]++;
          outstanding.delete(index);
          found = 1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf("unexpected report bank %0d reason %0d", err.mem, err.syndrome));
      end
      last_report = now;
    end else if (err.valid !== 1'b0) begin
      fail("report valid unknown");
    end

    // reports go out one per cycle while errors wait, and none waits too long
    pending_old = 0;
    foreach (outstanding[index]) begin
      if (now - outstanding[index].cycle >= 4) pending_old = 1;
      if (now - outstanding[index].cycle == ReportBound) begin
        fail($sformatf(
             "no report for bank %0d reason %0d within %0d cycles",
             outstanding[index].bank,
             outstanding[index].reason,
             ReportBound
             ));
      end
    end
    checks++;
    if (pending_old && err.valid !== 1'b1) fail("an error waits but no report is sent");

    // alarm while any error waits for its report, and within the budget of its cause
    alarm_due = 0;
    foreach (outstanding[index]) begin
      if (now - outstanding[index].cycle >= 2) alarm_due = 1;
    end
    checks++;
    if (alarm_due && alarm !== 1'b1) fail("an error waits for its report without the alarm");
    if (alarm === 1'b1) begin
      for (int index = alarm_watch.size() - 1; index >= 0; index--) begin
        if (alarm_watch[index].cycle < now) begin
          if (now - alarm_watch[index].cycle > alarm_latency_max) begin
            alarm_latency_max = int'(now - alarm_watch[index].cycle);
          end
          alarm_watch.delete(index);
        end
      end
      checks++;
      if (outstanding.size() == 0 && now - last_report > 2) fail("alarm without a waiting error");
    end else if (alarm !== 1'b0) begin
      fail("alarm unknown");
    end
    foreach (alarm_watch[index]) begin
      if (now - alarm_watch[index].cycle == AlarmBudget + 1) begin
        fail($sformatf(
             "no alarm within %0d cycles of the error of bank %0d",
             AlarmBudget,
             alarm_watch[index].bank
             ));
      end
    end
  endfunction

  always @(negedge clk) begin
    if (m_valid) begin
      compare();
      check_reports();
    end
    if (now > CycleLimit) begin
      $display("FAIL tb_power: watchdog at cycle %0d", now);
      $fatal(1, "watchdog");
    end
  end

  // stand-in for the bank map: random wants per bank
  bit random_wants = 0;
  int want_percent = 3;

  function automatic power_want_e random_want();
    int draw;
    draw = $urandom_range(99);
    if (draw < 45) return WantOn;
    if (draw < 75) return WantRetain;
    return WantOff;
  endfunction

  always @(posedge clk) begin
    #1;
    if (random_wants) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if ($urandom_range(99) < want_percent) want[bank] = random_want();
      end
    end
  end

  // helpers
  task automatic next_cycle(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic set_latency(int bank, int rise_low, int rise_high, int fall_low, int fall_high);
    rise_min[bank] = rise_low;
    rise_max[bank] = rise_high;
    fall_min[bank] = fall_low;
    fall_max[bank] = fall_high;
  endtask

  task automatic set_all_latency(int low, int high);
    for (int bank = 0; bank < NumBanks; bank++) set_latency(bank, low, high, low, high);
  endtask

  task automatic set_all_wants(power_want_e value);
    for (int bank = 0; bank < NumBanks; bank++) want[bank] = value;
  endtask

  // reset values in the first cycle after reset, and boot wants ignored
  task automatic check_first_cycle();
    for (int bank = 0; bank < NumBanks; bank++) begin
      expect_true(req[bank] === 1'b0 && ret[bank] === 1'b0, $sformatf(
                  "bank %0d request or mode high after reset", bank));
      expect_true(
          power.state[bank] === PowerOn && power.on[bank] === 1'b1 &&
                  power.fault[bank] === 1'b0 && power.boot_dead[bank] === 1'b0,
          $sformatf("bank %0d view not reset", bank));
    end
    expect_true(power.boot_done === 1'b0, "boot_done high after reset");
    expect_true(err.valid === 1'b0 && alarm === 1'b0, "report or alarm after reset");
    expect_true(power.gatings === '0 && power.wakes === '0 && power.errors === '0,
                "counts not cleared by reset");
  endtask

  // acknowledges raised by hand while the reset is applied
  bit raise_in_reset[NumBanks];

  task automatic apply_reset(int cycles, bit boot_wants = 1);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    random_wants = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (raise_in_reset[bank]) ack_pin[bank] = 1'b1;
      raise_in_reset[bank] = 0;
    end
    next_cycle(cycles);
    rst_n = 1'b1;
    seen_reports.delete();
    // the first cycle after reset asks for gating, which the boot phase must hold off
    if (boot_wants) set_all_wants(WantRetain);
    @(negedge clk);
    check_first_cycle();
    next_cycle(1);
  endtask

  task automatic wait_boot(longint limit = 8000);
    longint start;
    start = now;
    while (power.boot_done !== 1'b1) begin
      next_cycle(1);
      if (now - start > limit) begin
        fail("boot power phase does not end");
        return;
      end
    end
  endtask

  task automatic wait_state(int bank, power_state_e state, int limit = 400);
    int waited;
    waited = 0;
    while (power.state[bank] !== state) begin
      next_cycle(1);
      waited++;
      if (waited > limit) begin
        fail($sformatf("bank %0d does not reach state %0d", bank, state));
        return;
      end
    end
  endtask

  task automatic wait_quiet(int cycles);
    next_cycle(cycles);
    while (outstanding.size() > 0) next_cycle(1);
    next_cycle(CountLag + 2);
  endtask

  function automatic bit was_reported(int bank, check_t reason);
    foreach (seen_reports[index]) begin
      if (seen_reports[index].bank == bank && seen_reports[index].reason == int'(reason)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int reports_of(int bank);
    int count;
    count = 0;
    foreach (seen_reports[index]) begin
      if (seen_reports[index].bank == bank) count++;
    end
    return count;
  endfunction

  task automatic expect_report(int bank, check_t reason);
    expect_true(was_reported(bank, reason), $sformatf(
                "bank %0d was not reported with reason %0d", bank, reason));
    expect_true(power.fault[bank] === 1'b1, $sformatf("bank %0d has no fault", bank));
  endtask

  task automatic expect_no_report(int bank);
    expect_true(reports_of(bank) == 0, $sformatf("bank %0d was reported", bank));
    expect_true(power.fault[bank] === 1'b0, $sformatf("bank %0d has a fault", bank));
  endtask

  // power up with every acknowledge low and short latencies
  task automatic fresh_start(int timeout, int low = 0, int high = 4);
    set_all_latency(low, high);
    for (int bank = 0; bank < NumBanks; bank++) silent[bank] = 0;
    timeout_cfg = PowerTimeoutWidth'(timeout);
    set_all_wants(WantOn);
    apply_reset(3);
    set_all_wants(WantOn);
    wait_boot();
  endtask

  // cases
  task automatic case_plain_boot();
    longint first;
    case_name = "plain boot";
    set_all_latency(0, 4);
    timeout_cfg = PowerTimeoutWidth'(PowerTimeoutReset);
    // long enough for a handshake that the random start state began to finish within it
    apply_reset(20);
    first = now - 1;
    wait_boot();
    expect_true(now - first == BootWindow, $sformatf(
                "boot power phase took %0d cycles, expected %0d", now - first, BootWindow));
    // requests follow the wants from the cycle after the phase
    set_all_wants(WantRetain);
    next_cycle(40);
    for (int bank = 0; bank < NumBanks; bank++) begin
      expect_true(power.state[bank] === PowerOff && ret[bank] === 1'b1, $sformatf(
                  "bank %0d not retained", bank));
    end
    set_all_wants(WantOn);
    wait_quiet(40);
    expect_true(power.gatings == NumBanks && power.wakes == NumBanks, "plain boot counts");
  endtask

  task automatic case_random(int epochs, int cycles);
    for (int epoch = 0; epoch < epochs; epoch++) begin
      int timeout;
      int slow_bank;
      case_name = $sformatf("random epoch %0d", epoch);
      timeout = (epoch % 3 == 0) ? $urandom_range(15, 0) : $urandom_range(80, 16);
      timeout_cfg = PowerTimeoutWidth'(timeout);
      for (int bank = 0; bank < NumBanks; bank++) begin
        silent[bank] = 0;
        set_latency(bank, 0, $urandom_range(10), 0, $urandom_range(10));
      end
      // one bank close to the timeout on both edges
      slow_bank = $urandom_range(NumBanks - 1);
      set_latency(slow_bank, 8, 20, 8, 20);
      // reset lands in whatever handshake the previous epoch left
      apply_reset($urandom_range(5, 2));
      random_wants = 1;
      want_percent = $urandom_range(8, 1);
      for (int step = 0; step < cycles; step++) begin
        next_cycle(1);
        if ($urandom_range(999) == 0) begin
          int bank;
          bank = $urandom_range(NumBanks - 1);
          ack_pin[bank] = !ack_pin[bank];
        end
        if ($urandom_range(499) == 0) begin
          timeout_cfg = PowerTimeoutWidth'($urandom_range(80, 0));
        end
      end
      random_wants = 0;
    end
  endtask

  task automatic case_handshake_errors();
    int timeout;
    case_name = "handshake errors";
    timeout   = 40;
    fresh_start(timeout);

    // timeout entering: the acknowledge comes too late
    set_latency(3, timeout + 10, timeout + 10, 0, 2);
    want[3] = WantRetain;
    // timeout leaving: off in time, then too slow to come back
    set_latency(4, 0, 2, timeout + 10, timeout + 10);
    want[4]   = WantOff;
    // never answering a request, and never answering a wake
    silent[5] = 1;
    want[5]   = WantRetain;
    want[12]  = WantRetain;
    // spurious fall while off
    want[7]   = WantRetain;
    next_cycle(20);
    wait_state(4, PowerOff);
    wait_state(12, PowerOff);
    wait_state(7, PowerOff);
    want[4] = WantOn;
    silent[12] = 1;
    want[12] = WantOn;
    ack_pin[7] = 1'b0;
    // spurious rise while on
    ack_pin[6] = 1'b1;
    next_cycle(timeout + 30);
    wait_quiet(10);
    expect_report(3, PowerErrTimeoutEnter);
    expect_report(4, PowerErrTimeoutLeave);
    expect_report(5, PowerErrTimeoutEnter);
    expect_report(12, PowerErrTimeoutLeave);
    expect_report(6, PowerErrRiseOn);
    expect_report(7, PowerErrFallOff);
    expect_true(power.on[6] === 1'b0, "bank 6 on after a spurious rise");

    // requests stay frozen after an error
    want[3] = WantOn;
    want[5] = WantOn;
    want[6] = WantRetain;
    want[7] = WantOn;
    next_cycle(100);
    expect_true(req[3] && req[5] && !req[6] && req[7], "request moved after an error");
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!(bank inside {3, 4, 5, 6, 7, 12})) expect_no_report(bank);
    end
    expect_true(power.errors == 6, $sformatf("error count %0d, expected 6", power.errors));
  endtask

  task automatic case_timeout_edges();
    // with the timeout at its floor the acknowledge may be seen 16 cycles after the edge;
    // the round trip through the model is three cycles plus its latency
    case_name = "timeout edges";
    fresh_start(5);
    set_latency(13, TimeoutFloor - 3, TimeoutFloor - 3, TimeoutFloor - 3, TimeoutFloor - 3);
    set_latency(14, TimeoutFloor - 2, TimeoutFloor - 2, 0, 0);
    set_latency(15, 0, 0, TimeoutFloor - 2, TimeoutFloor - 2);
    want[13] = WantRetain;
    want[14] = WantRetain;
    want[15] = WantRetain;
    next_cycle(30);
    want[13] = WantOn;
    want[15] = WantOn;
    wait_quiet(40);
    expect_no_report(13);
    expect_report(14, PowerErrTimeoutEnter);
    expect_report(15, PowerErrTimeoutLeave);
    expect_true(req[13] === 1'b0 && power.state[13] === PowerOn, "bank 13 not back on");

    // the timeout in force at the edge applies, not a later one
    timeout_cfg = 16'd100;
    set_latency(16, 40, 40, 0, 0);
    set_latency(17, 40, 40, 0, 0);
    want[16] = WantRetain;
    @(posedge req[16]);
    #1;
    timeout_cfg = 16'd16;
    want[17] = WantRetain;
    @(posedge req[17]);
    #1;
    timeout_cfg = 16'd100;
    wait_quiet(80);
    expect_no_report(16);
    expect_report(17, PowerErrTimeoutEnter);
  endtask

  task automatic case_wake_while_entering();
    power_state_e seen[$];
    int pin_high;
    bit fall_seen;
    case_name = "wake while entering";
    fresh_start(100);
    set_latency(8, 20, 20, 3, 3);
    want[8] = WantRetain;
    wait_state(8, PowerEntering);
    next_cycle(3);
    want[8] = WantOn;
    // the request falls only after the acknowledge has risen and passed the synchronizer;
    // the view never shows the bank on between entering and leaving
    seen.push_back(power.state[8]);
    pin_high  = 0;
    fall_seen = 0;
    repeat (80) begin
      next_cycle(1);
      if (req[8] === 1'b0 && !fall_seen) begin
        fall_seen = 1;
        expect_true(pin_high >= 2, $sformatf(
                    "request fell %0d cycles after the acknowledge rose", pin_high));
      end
      if (ack_pin[8]) pin_high++;
      if (power.state[8] != seen[$]) seen.push_back(power.state[8]);
    end
    expect_true(
        fall_seen && seen[0] == PowerEntering && seen[$] == PowerOn &&
                seen[$-1] == PowerLeaving && seen.size() <= 4,
        $sformatf("state sequence of a wake while entering is %p", seen));
    expect_no_report(8);

    // the mode is held while off, whatever the want says, until the next rising request
    set_latency(9, 2, 2, 2, 2);
    want[9] = WantRetain;
    wait_state(9, PowerOff);
    want[9] = WantOff;
    next_cycle(10);
    expect_true(ret[9] === 1'b1, "mode changed while off");
    want[9] = WantOn;
    wait_state(9, PowerOn);
    want[9] = WantOff;
    wait_state(9, PowerOff);
    expect_true(ret[9] === 1'b0, "power-off mode not taken");
    want[9] = WantOn;
    wait_quiet(20);
  endtask

  task automatic case_error_burst();
    int first_valid;
    int valid_run;
    case_name = "error burst";
    fresh_start(60);

    // every bank rises spuriously in one cycle
    next_cycle(5);
    for (int bank = 0; bank < NumBanks; bank++) ack_pin[bank] = 1'b1;
    valid_run   = 0;
    first_valid = -1;
    repeat (NumBanks + 10) begin
      next_cycle(1);
      if (err.valid === 1'b1) begin
        valid_run++;
        if (first_valid < 0) first_valid = int'(now);
      end
    end
    expect_true(valid_run == NumBanks, $sformatf("%0d reports for %0d errors", valid_run, NumBanks
                ));
    for (int bank = 0; bank < NumBanks; bank++) expect_report(bank, PowerErrRiseOn);
    wait_quiet(20);

    // every bank times out in one cycle
    case_name = "timeout burst";
    fresh_start(16);
    for (int bank = 0; bank < NumBanks; bank++) silent[bank] = 1;
    set_all_wants(WantOff);
    next_cycle(60);
    wait_quiet(10);
    for (int bank = 0; bank < NumBanks; bank++) expect_report(bank, PowerErrTimeoutEnter);
    expect_true(power.errors == NumBanks, "error count after the timeout burst");

    // reset while reports wait: they are dropped with the rest of the state
    case_name = "reset during a burst";
    fresh_start(60);
    for (int bank = 0; bank < NumBanks; bank++) ack_pin[bank] = 1'b1;
    next_cycle(12);
    expect_true(err.valid === 1'b1, "burst not reporting");
    apply_reset(2, 0);
    repeat (20) begin
      expect_true(err.valid === 1'b0 && alarm === 1'b0, "report after reset");
      next_cycle(1);
    end
    for (int bank = 0; bank < NumBanks; bank++) silent[bank] = 0;
    wait_boot();
    wait_quiet(20);
  endtask

  task automatic case_boot_phase();
    longint first;
    case_name = "boot late acknowledges";
    set_all_latency(0, 3);
    timeout_cfg = 16'd64;
    set_all_wants(WantOn);
    // bank 2 high at reset, bank 9 rises late in the phase
    silent[2] = 1;
    silent[9] = 1;
    raise_in_reset[2] = 1;
    apply_reset(3);
    first = now - 1;
    next_cycle(200);
    ack_pin[2] = 1'b0;
    next_cycle(100);
    ack_pin[9] = 1'b1;
    next_cycle(150);
    ack_pin[9] = 1'b0;
    silent[2]  = 0;
    silent[9]  = 0;
    wait_boot();
    expect_true(now - first > 450 + BootWindow, "boot ended before the late acknowledge settled");
    for (int bank = 0; bank < NumBanks; bank++) expect_no_report(bank);
    set_all_wants(WantOn);
    want[2] = WantRetain;
    want[9] = WantOff;
    wait_quiet(30);
    expect_true(power.state[2] === PowerOff && power.state[9] === PowerOff,
                "banks with a late acknowledge not usable");

    case_name = "boot dead banks";
    set_all_wants(WantOn);
    silent[10] = 1;
    silent[11] = 1;
    raise_in_reset[10] = 1;
    apply_reset(2);
    // bank 10 never drops, bank 11 rises twice
    next_cycle(100);
    ack_pin[11] = 1'b1;
    next_cycle(100);
    ack_pin[11] = 1'b0;
    next_cycle(100);
    ack_pin[11] = 1'b1;
    next_cycle(20);
    expect_report(11, PowerErrBoot);
    expect_true(power.boot_dead[11] === 1'b1, "bank 11 not dead after a second rise");
    ack_pin[11] = 1'b0;
    wait_boot();
    next_cycle(5);
    expect_report(10, PowerErrBoot);
    expect_true(power.boot_dead[10] === 1'b1, "bank 10 not dead");
    set_all_wants(WantRetain);
    next_cycle(50);
    expect_true(req[10] === 1'b0 && req[11] === 1'b0, "request of a dead bank rose");
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank != 10 && bank != 11) begin
        expect_no_report(bank);
        expect_true(power.state[bank] === PowerOff, $sformatf("bank %0d not off", bank));
      end
    end
    set_all_wants(WantOn);
    silent[10] = 0;
    silent[11] = 0;
    wait_quiet(30);
  endtask

  // banks 0-7 on, 8-15 entering, 16-23 off and 24-31 leaving when the reset comes
  task automatic case_reset_states(int round);
    int timeout;
    case_name = $sformatf("reset in every state, round %0d", round);
    timeout   = 200;
    fresh_start(timeout);
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank >= 8 && bank < 16) set_latency(bank, 60, 120, 0, 4);
      else if (bank >= 24 && bank < 32) set_latency(bank, 0, 4, 60, 120);
      else set_latency(bank, 0, 4, 0, 4);
    end
    for (int bank = 8; bank < 32; bank++) want[bank] = (bank % 2 == 0) ? WantRetain : WantOff;
    for (int bank = 16; bank < 32; bank++) wait_state(bank, PowerOff);
    for (int bank = 24; bank < 32; bank++) want[bank] = WantOn;
    next_cycle($urandom_range(40, 4));
    for (int bank = 0; bank < 32; bank++) begin
      power_state_e expected;
      expected = (bank < 8) ? PowerOn : (bank < 16) ? PowerEntering :
          (bank < 24) ? PowerOff : PowerLeaving;
      expect_true(power.state[bank] === expected, $sformatf(
                  "bank %0d in state %0d before the reset", bank, power.state[bank]));
    end
    apply_reset($urandom_range(4, 2));
    wait_boot();
    for (int bank = 0; bank < NumBanks; bank++) expect_no_report(bank);
    set_all_wants(WantOn);
    wait_quiet(20);
  endtask

  task automatic case_saturation();
    case_name = "count saturation";
    fresh_start(64);
    @(posedge clk);
    #2;
    force dut.g_count[0].total_q = 32'hffff_fffd;
    force dut.g_count[1].total_q = 32'hffff_fffe;
    #1;
    release dut.g_count[0].total_q;
    release dut.g_count[1].total_q;
    m_gatings = 64'hffff_fffd;
    m_wakes   = 64'hffff_fffe;
    for (int age = 0; age < CountLag; age++) begin
      m_count_history[0][age] = m_gatings;
      m_count_history[1][age] = m_wakes;
    end
    set_all_wants(WantRetain);
    next_cycle(30);
    set_all_wants(WantOn);
    wait_quiet(30);
    expect_true(power.gatings == 32'hffff_ffff && power.wakes == 32'hffff_ffff,
                "counts do not saturate");
  endtask

  initial begin
    rst_n = 1'b0;
    timeout_cfg = PowerTimeoutReset;
    for (int bank = 0; bank < NumBanks; bank++) begin
      want[bank] = WantOn;
      silent[bank] = 0;
      raise_in_reset[bank] = 0;
      set_latency(bank, 0, 2, 0, 2);
    end

    case_plain_boot();
    case_handshake_errors();
    case_timeout_edges();
    case_wake_while_entering();
    case_error_burst();
    case_boot_phase();
    for (int round = 0; round < 3; round++) case_reset_states(round);
    case_saturation();
    case_random(9, 6000);
    case_name = "end";
    wait_quiet(50);

    $display("reports %0d, largest report wait %0d cycles, largest alarm latency %0d cycles",
             reports_total, report_latency_max, alarm_latency_max);
    $display("reports by reason: enter %0d, leave %0d, rise on %0d, fall off %0d, boot %0d",
             reports_by_reason[PowerErrTimeoutEnter], reports_by_reason[PowerErrTimeoutLeave],
             reports_by_reason[PowerErrRiseOn], reports_by_reason[PowerErrFallOff],
             reports_by_reason[PowerErrBoot]);
    $display("checks %0d, mismatches %0d, cycles %0d", checks, errors, now);
    expect_true(alarm_latency_max <= AlarmBudget && reports_total > 0, "alarm latency");
    if (errors == 0) begin
      $display("PASS tb_power");
      $finish;
    end else begin
      $display("FAIL tb_power: %0d mismatches", errors);
      $fatal(1, "tb_power failed");
    end
  end

endmodule
