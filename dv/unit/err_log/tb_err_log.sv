module tb_err_log;
  import pcs_pkg::*;

  localparam int unsigned NumSources = 6;
  localparam int unsigned CycleLimit = 200000;
  localparam logic [CounterWidth-1:0] CounterMax = '1;

  typedef struct packed {
    err_class_e err_class;
    mem_id_t    mem;
    ref_addr_t  addr;
    check_t     syndrome;
  } record_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init_done;
  logic power_alarm;
  logic [1:0] fault;
  logic irq;

  // stimulus
  logic [NumSources-1:0] drive_valid;
  record_t [NumSources-1:0] drive_record;
  logic [NumAlarms-1:0] alarm_enable;
  logic [NumAlarms-1:0] alarm_clear;
  logic force_fault;
  logic [NumIrqs-1:0] irq_enable;
  logic [NumIrqs-1:0] irq_clear;
  logic fifo_pop;
  logic [NumErrClasses-1:0] count_clear;
  logic [NumErrClasses-1:0][ThresholdWidth-1:0] threshold;

  pcs_err_if report[NumSources] ();
  pcs_log_if log ();

  for (genvar source = 0; source < NumSources; source++) begin : g_drive
    assign report[source].valid = drive_valid[source];
    assign report[source].err_class = drive_record[source].err_class;
    assign report[source].mem = drive_record[source].mem;
    assign report[source].addr = drive_record[source].addr;
    assign report[source].syndrome = drive_record[source].syndrome;
  end

  assign log.alarm_enable = alarm_enable;
  assign log.alarm_clear = alarm_clear;
  assign log.force_fault = force_fault;
  assign log.irq_enable = irq_enable;
  assign log.irq_clear = irq_clear;
  assign log.fifo_pop = fifo_pop;
  assign log.count_clear = count_clear;
  assign log.threshold = threshold;

  pcs_err_log #(
      .NumSources(NumSources)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .power_alarm_i(power_alarm),
      .report       (report),
      .log          (log),
      .fault_o      (fault),
      .irq_o        (irq)
  );

  always #5 clk = ~clk;

  // reference model, one step per clock edge from the inputs seen at that edge
  logic [NumSources-1:0] m_report_valid;
  err_class_e [NumSources-1:0] m_report_class;
  logic [NumAlarms-1:0] m_alarm_clear;
  logic [NumIrqs-1:0] m_irq_clear;
  logic [NumErrClasses-1:0] m_count_clear[2];
  logic m_force;
  logic m_power;
  logic m_pop;
  logic [NumAlarms-1:0] m_alarm;
  logic [NumIrqs-1:0] m_irq;
  logic m_irq_out;
  logic [1:0] m_fault;
  int unsigned m_increment[NumErrClasses];
  logic [CounterWidth-1:0] m_count[NumErrClasses];
  logic [NumSources-1:0] m_hold_valid;
  record_t m_hold[NumSources];
  int unsigned m_next_source;
  record_t m_fifo[$];
  int unsigned m_lost_pending;
  bit m_crossed;
  logic [CounterWidth-1:0] m_lost;
  int unsigned fifo_pushes;

  function automatic int unsigned alarm_of(err_class_e err_class);
    case (err_class)
      ErrBankUe: return AlarmBankUe;
      ErrRefUe: return AlarmRefUe;
      ErrMarchFail: return AlarmMarchFail;
      ErrRetire: return AlarmRetire;
      ErrNoSpare: return AlarmNoSpare;
      ErrSignature: return AlarmSignature;
      ErrFuse: return AlarmFuse;
      ErrPower: return AlarmPower;
      ErrWrapRead: return AlarmWrapper;
      ErrWrapProtocol: return AlarmWrapper;
      ErrWrapOverdue: return AlarmOverdue;
      default: return NumAlarms;
    endcase
  endfunction

  function automatic logic [CounterWidth-1:0] saturating_add(logic [CounterWidth-1:0] base,
                                                             int unsigned amount);
    longint unsigned sum;
    sum = longint'(base) + longint'(amount);
    return (sum > longint'(CounterMax)) ? CounterMax : CounterWidth'(sum);
  endfunction

  task automatic model_reset();
    m_report_valid = '0;
    m_alarm_clear = '0;
    m_irq_clear = '0;
    m_count_clear[0] = '0;
    m_count_clear[1] = '0;
    m_force = 1'b0;
    m_power = 1'b0;
    m_pop = 1'b0;
    m_alarm = '0;
    m_irq = '0;
    m_irq_out = 1'b0;
    m_fault = FaultCodeFault;
    m_hold_valid = '0;
    m_next_source = 0;
    m_fifo.delete();
    m_lost_pending = 0;
    m_crossed = 0;
    m_lost = '0;
    for (int k = 0; k < NumErrClasses; k++) begin
      m_increment[k] = 0;
      m_count[k] = '0;
    end
  endtask

  task automatic model_step();
    logic [NumAlarms-1:0] alarm_set;
    logic [NumAlarms-1:0] alarm_next;
    logic [NumIrqs-1:0] irq_set;
    int unsigned increment_next[NumErrClasses];
    int grant;
    logic [NumSources-1:0] hold_next;
    int unsigned lost_next;
    bit overrun;
    bit crossed;
    bit pushed;

    // alarms and fault from the registered reports
    alarm_set = '0;
    overrun   = 0;
    for (int k = 0; k < NumErrClasses; k++) increment_next[k] = 0;
    for (int source = 0; source < NumSources; source++) begin
      if (m_report_valid[source]) begin
        increment_next[m_report_class[source]]++;
        if (alarm_of(m_report_class[source]) < NumAlarms) begin
          alarm_set[alarm_of(m_report_class[source])] = 1'b1;
        end
        if (m_report_class[source] == ErrOverrun) overrun = 1;
      end
    end
    alarm_set[AlarmForced] = m_force;
    if (m_power) alarm_set[AlarmPower] = 1'b1;
    alarm_next = (m_alarm & ~m_alarm_clear) | alarm_set;

    // counters
    crossed = 0;
    for (int k = 0; k < NumErrClasses; k++) begin
      logic [CounterWidth-1:0] base;
      logic [CounterWidth-1:0] next;
      base = m_count_clear[1][k] ? '0 : m_count[k];
      next = saturating_add(base, m_increment[k]);
      if (threshold[k] != 0 && base < CounterWidth'(threshold[k]) &&
          next >= CounterWidth'(threshold[k])) begin
        crossed = 1;
      end
      m_count[k] = next;
      m_increment[k] = increment_next[k];
    end

    // holding registers and fifo
    grant = -1;
    for (int offset = 0; offset < NumSources; offset++) begin
      int source;
      source = (m_next_source + offset) % NumSources;
      if (grant < 0 && m_hold_valid[source]) grant = source;
    end
    lost_next = 0;
    pushed = 0;
    if (m_pop && m_fifo.size() > 0) void'(m_fifo.pop_front());
    if (grant >= 0) begin
      if (m_fifo.size() < FifoDepth) begin
        m_fifo.push_back(m_hold[grant]);
        pushed = 1;
        fifo_pushes++;
      end else begin
        lost_next++;
      end
      m_next_source = (grant + 1) % NumSources;
    end
    hold_next = m_hold_valid;
    if (grant >= 0) hold_next[grant] = 1'b0;
    for (int source = 0; source < NumSources; source++) begin
      if (drive_valid[source]) begin
        if (!hold_next[source]) begin
          hold_next[source] = 1'b1;
          m_hold[source] = drive_record[source];
        end else begin
          lost_next++;
        end
      end
    end
    m_hold_valid = hold_next;

    // interrupts
    irq_set = '0;
    irq_set[IrqAlarm] = |(alarm_set & (~m_alarm | m_alarm_clear) & alarm_enable);
    irq_set[IrqOverrun] = overrun;
    irq_set[IrqThreshold] = m_crossed;
    m_crossed = crossed;
    irq_set[IrqFifo] = pushed;
    irq_set[IrqLost] = m_lost_pending != 0;
    m_irq_out = |(m_irq & irq_enable);
    m_irq = (m_irq & ~m_irq_clear) | irq_set;
    m_lost = saturating_add(m_lost, m_lost_pending);
    m_lost_pending = lost_next;

    m_fault = (!init_done || (|(alarm_next & alarm_enable))) ? FaultCodeFault : FaultCodeOk;
    m_alarm = alarm_next;

    // input registers
    m_report_valid = drive_valid;
    for (int source = 0; source < NumSources; source++) begin
      m_report_class[source] = drive_record[source].err_class;
    end
    m_alarm_clear = alarm_clear;
    m_irq_clear = irq_clear;
    m_count_clear[1] = m_count_clear[0];
    m_count_clear[0] = count_clear;
    m_force = force_fault;
    m_power = power_alarm;
    m_pop = fifo_pop;
  endtask

  // compare after every edge
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic expect_equal(string what, longint unsigned actual, longint unsigned expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("mismatch at cycle %0d: %s is %0h, expected %0h", cycle, what, actual, expected);
      end
    end
  endtask

  task automatic compare();
    record_t head;
    expect_equal("fault_o", fault, m_fault);
    expect_equal("irq_o", irq, m_irq_out);
    expect_equal("alarm_status", log.alarm_status, m_alarm);
    expect_equal("irq_status", log.irq_status, m_irq);
    expect_equal("fifo_lost", log.fifo_lost, m_lost);
    expect_equal("fifo_count", log.fifo_count, m_fifo.size());
    expect_equal("fifo_empty", log.fifo_empty, m_fifo.size() == 0);
    expect_equal("fifo_full", log.fifo_full, m_fifo.size() == FifoDepth);
    for (int k = 0; k < NumErrClasses; k++) begin
      expect_equal($sformatf("count[%0d]", k), log.count[k], m_count[k]);
    end
    if (m_fifo.size() > 0) begin
      head = m_fifo[0];
      expect_equal("head_class", log.head_class, head.err_class);
      expect_equal("head_mem", log.head_mem, head.mem);
      expect_equal("head_addr", log.head_addr, head.addr);
      expect_equal("head_syndrome", log.head_syndrome, head.syndrome);
    end
  endtask

  // measurements
  int unsigned reports_total;
  int unsigned popped_total;
  int unsigned alarm_reports;
  int unsigned power_alarms;
  int unsigned wrapper_alarms;
  int unsigned wrapper_latency_max;
  int unsigned latency_max;
  longint alarm_pending_since = -1;
  logic [NumAlarms-1:0] pending_enable;
  bit saturated_seen;
  int unsigned arrive_collisions;
  int unsigned clear_races;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (m_pop && log.fifo_empty == 1'b0) popped_total++;
      for (int source = 0; source < NumSources; source++) begin
        if (drive_valid[source]) reports_total++;
      end
      for (int source = 0; source < NumSources; source++) begin
        if (drive_valid[source] && alarm_of(
                drive_record[source].err_class
            ) < NumAlarms && alarm_enable[alarm_of(
                drive_record[source].err_class
            )] && init_done && fault == FaultCodeOk && alarm_pending_since < 0) begin
          alarm_pending_since = cycle;
          pending_enable = alarm_enable;
          alarm_reports++;
        end
        if (drive_valid[source] && m_hold_valid[source]) arrive_collisions++;
      end
      if (power_alarm && alarm_enable[AlarmPower] && init_done && fault == FaultCodeOk &&
          alarm_pending_since < 0) begin
        alarm_pending_since = cycle;
        pending_enable = alarm_enable;
        power_alarms++;
      end
      if ((alarm_clear & m_alarm) != 0 && m_report_valid != 0) clear_races++;
      model_step();
    end
  end

  always @(negedge clk) begin
    cycle++;
    compare();
    if (log.count[ErrBankCe] == CounterMax) saturated_seen = 1;
    if (alarm_pending_since >= 0 && (alarm_enable != pending_enable || !init_done)) begin
      alarm_pending_since = -1;
    end
    if (alarm_pending_since >= 0 && fault == FaultCodeFault) begin
      if (cycle - alarm_pending_since > latency_max) begin
        latency_max = int'(cycle - alarm_pending_since);
      end
      alarm_pending_since = -1;
    end
    if (cycle > CycleLimit) begin
      $display("FAIL err_log: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // random traffic with controls
  int unsigned report_percent;
  int unsigned pop_percent;
  int unsigned clear_percent = 3;
  int unsigned power_permille = 4;
  bit directed = 1'b0;

  task automatic drive_cycle(bit quiet);
    // directed steps set the controls themselves and only want the reports dropped
    if (directed) begin
      drive_valid = '0;
      return;
    end
    for (int source = 0; source < NumSources; source++) begin
      drive_valid[source] = !quiet && ($urandom_range(99) < report_percent);
      drive_record[source].err_class = err_class_e'($urandom_range(ErrWrapOverdue));
      drive_record[source].mem = mem_id_t'($urandom);
      drive_record[source].addr = ref_addr_t'($urandom);
      drive_record[source].syndrome = check_t'($urandom);
    end
    alarm_clear = ($urandom_range(99) < 8) ? NumAlarms'($urandom) : '0;
    irq_clear = ($urandom_range(99) < 8) ? NumIrqs'($urandom) : '0;
    count_clear = ($urandom_range(99) < clear_percent) ? NumErrClasses'($urandom) : '0;
    fifo_pop = $urandom_range(99) < pop_percent;
    // quiet cycles keep the forced fault, whose checks expect it where they left it
    if (!quiet && $urandom_range(999) < 5) force_fault = !force_fault;
    // the power controller holds its alarm while errors are pending, for a few cycles at a time
    if (!quiet && (power_alarm ? ($urandom_range(
            9
        ) < 3) : ($urandom_range(
            999
        ) < power_permille))) begin
      power_alarm = !power_alarm;
    end
    if ($urandom_range(999) < 5) alarm_enable = NumAlarms'($urandom);
    if ($urandom_range(999) < 5) irq_enable = NumIrqs'($urandom);
    if ($urandom_range(999) < 5) begin
      for (int k = 0; k < NumErrClasses; k++) begin
        threshold[k] = ($urandom_range(3) == 0) ? '0 : ThresholdWidth'($urandom_range(1, 60));
      end
    end
  endtask

  task automatic run_cycles(int unsigned count, bit quiet);
    repeat (count) begin
      @(posedge clk);
      #1;
      drive_cycle(quiet);
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reports_total = 0;
    popped_total = 0;
  endtask

  task automatic drain_and_check_conservation(string phase);
    int unsigned lost;
    report_percent = 0;
    pop_percent = 0;
    run_cycles(2 * NumSources + 8, 1);
    lost = log.fifo_lost;
    fifo_pop = 1'b0;
    while (log.fifo_empty == 1'b0) begin
      @(posedge clk);
      #1;
      fifo_pop = 1'b1;
      @(posedge clk);
      #1;
      fifo_pop = 1'b0;
      repeat (2) @(posedge clk);
      #1;
    end
    $display("%s: %0d reports, %0d popped, %0d lost, %0d in holding registers", phase,
             reports_total, popped_total, lost, $countones(dut.hold_valid_q));
    checks++;
    if (popped_total + lost != reports_total) begin
      errors++;
      $display("mismatch: popped and lost reports do not add up to the reports");
    end
  endtask

  // one wrapper report of a class from its first cycle to fault_o, with its counter and the
  // threshold interrupt when the counter reaches the threshold
  task automatic wrapper_check(err_class_e err_class, int unsigned alarm_bit);
    int unsigned waited = 0;
    alarm_clear = '1;
    irq_clear = '1;
    count_clear[err_class] = 1'b1;
    threshold[err_class] = ThresholdWidth'(1);
    run_cycles(1, 1);
    alarm_clear = '0;
    irq_clear   = '0;
    count_clear = '0;
    run_cycles(4, 1);
    checks++;
    if (fault !== FaultCodeOk || log.alarm_status != '0) begin
      errors++;
      $display("mismatch at cycle %0d: class %0d: alarms not clear before the report", cycle,
               err_class);
    end
    drive_valid[NumSources-1] = 1'b1;
    drive_record[NumSources-1] = '{
        err_class: err_class,
        mem: MemIdWrapperBase + 6'(alarm_bit),
        addr: '0,
        syndrome: (err_class == ErrWrapProtocol) ? WrapErrAckLate : '0
    };
    run_cycles(1, 1);
    drive_valid = '0;
    while (fault !== FaultCodeFault && waited < 20) begin
      run_cycles(1, 1);
      waited++;
    end
    run_cycles(4, 1);
    checks++;
    if (waited > 16 || log.alarm_status != (NumAlarms'(1) << alarm_bit)) begin
      errors++;
      $display("mismatch at cycle %0d: class %0d: fault_o after %0d cycles, alarms %b", cycle,
               err_class, waited, log.alarm_status);
    end
    checks++;
    if (log.count[err_class] != 1 || !log.irq_status[IrqThreshold] ||
        !log.irq_status[IrqAlarm]) begin
      errors++;
      $display("mismatch at cycle %0d: class %0d: count %0d, interrupts %b", cycle, err_class,
               log.count[err_class], log.irq_status);
    end
    if (waited > wrapper_latency_max) wrapper_latency_max = waited;
    wrapper_alarms++;
  endtask

  task automatic power_check(string what, bit alarm_bit, logic [1:0] code);
    checks++;
    if (log.alarm_status[AlarmPower] !== alarm_bit || fault !== code) begin
      errors++;
      $display("mismatch at cycle %0d: %s: alarm bit 8 %b fault_o %b, expected %b and %b", cycle,
               what, log.alarm_status[AlarmPower], fault, alarm_bit, code);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    power_alarm = 1'b0;
    drive_valid = '0;
    drive_record = '0;
    alarm_enable = '1;
    alarm_clear = '0;
    force_fault = 1'b0;
    irq_enable = '1;
    irq_clear = '0;
    fifo_pop = 1'b0;
    count_clear = '0;
    for (int k = 0; k < NumErrClasses; k++) threshold[k] = ThresholdWidth'(k + 3);
    report_percent = 0;
    pop_percent = 30;

    // fault code in reset and until initialization ends
    repeat (3) @(posedge clk);
    #1;
    checks++;
    if (fault != FaultCodeFault) begin
      errors++;
      $display("mismatch: fault_o is %b in reset", fault);
    end
    rst_n = 1'b1;
    run_cycles(20, 1);
    checks++;
    if (fault != FaultCodeFault) begin
      errors++;
      $display("mismatch: fault_o is %b before initialization", fault);
    end
    init_done = 1'b1;
    run_cycles(4, 1);
    checks++;
    if (fault != FaultCodeOk) begin
      errors++;
      $display("mismatch: fault_o is %b after initialization with no alarm", fault);
    end

    // light traffic, then saturation of the fifo and the holding registers
    report_percent = 5;
    pop_percent = 40;
    run_cycles(20000, 0);
    report_percent = 60;
    pop_percent = 10;
    run_cycles(20000, 0);
    drain_and_check_conservation("random traffic");

    // power alarm: set from the power controller's pending errors and from class 12 reports,
    // held against a clear while pending, masked by its enable bit
    report_percent = 0;
    run_cycles(20, 1);
    directed = 1'b1;
    power_alarm = 1'b0;
    fifo_pop = 1'b0;
    count_clear = '0;
    irq_clear = '0;
    alarm_enable = '1;
    force_fault = 1'b0;
    run_cycles(2, 1);
    alarm_clear = '1;
    run_cycles(1, 1);
    alarm_clear = '0;
    run_cycles(4, 1);
    power_check("before the power alarm", 1'b0, FaultCodeOk);
    power_alarm = 1'b1;
    run_cycles(1, 1);
    power_alarm = 1'b1;
    alarm_clear[AlarmPower] = 1'b1;
    run_cycles(1, 1);
    power_check("power alarm held, clear while pending", 1'b1, FaultCodeFault);
    power_alarm = 1'b0;
    alarm_clear = '0;
    run_cycles(4, 1);
    power_check("power alarm after the pending error", 1'b1, FaultCodeFault);
    alarm_clear[AlarmPower] = 1'b1;
    run_cycles(1, 1);
    alarm_clear = '0;
    run_cycles(4, 1);
    power_check("power alarm cleared", 1'b0, FaultCodeOk);
    alarm_enable[AlarmPower] = 1'b0;
    power_alarm = 1'b1;
    run_cycles(1, 1);
    power_alarm = 1'b0;
    run_cycles(4, 1);
    power_check("masked power alarm", 1'b1, FaultCodeOk);
    alarm_enable[AlarmPower] = 1'b1;
    run_cycles(2, 1);
    power_check("power alarm enabled again", 1'b1, FaultCodeFault);
    alarm_clear[AlarmPower] = 1'b1;
    run_cycles(1, 1);
    alarm_clear = '0;
    drive_valid[2] = 1'b1;
    drive_record[2] = '{err_class: ErrPower, mem: 6'd17, addr: '0, syndrome: PowerErrRiseOn};
    run_cycles(1, 1);
    drive_valid = '0;
    run_cycles(6, 1);
    power_check("class 12 report", 1'b1, FaultCodeFault);
    checks++;
    if (log.count[ErrPower] == 0 || log.fifo_empty) begin
      errors++;
      $display("mismatch: class 12 report not counted or not queued");
    end

    // wrapper classes: read check and protocol errors share alarm bit 9, overdue sets bit 10
    fifo_pop = 1'b1;
    wrapper_check(ErrWrapRead, AlarmWrapper);
    wrapper_check(ErrWrapProtocol, AlarmWrapper);
    wrapper_check(ErrWrapOverdue, AlarmOverdue);
    fifo_pop = 1'b0;
    directed = 1'b0;

    // counter saturation from a value near the top
    report_percent = 50;
    pop_percent = 30;
    clear_percent = 0;
    @(posedge clk);
    #2;
    force dut.count_q[ErrBankCe] = CounterMax - 2;
    #1;
    release dut.count_q[ErrBankCe];
    m_count[ErrBankCe] = CounterMax - 2;
    run_cycles(200, 0);
    $display("count of bank_ce after saturation: %0h", log.count[ErrBankCe]);
    checks++;
    if (!saturated_seen) begin
      errors++;
      $display("mismatch: the bank_ce counter never reached saturation");
    end
    clear_percent  = 3;

    // reset in mid-traffic, then traffic in the first cycle after reset
    report_percent = 40;
    run_cycles(500, 0);
    apply_reset(2);
    drive_cycle(0);
    init_done = 1'b1;
    run_cycles(10000, 0);
    drain_and_check_conservation("after reset");

    $display(
        "alarm latency to fault_o: at most %0d cycles over %0d alarm reports and %0d power alarms",
        latency_max, alarm_reports, power_alarms);
    $display("wrapper alarms: %0d classes, at most %0d cycles to fault_o", wrapper_alarms,
             wrapper_latency_max);
    $display("fifo pushes %0d, holding register collisions %0d, clear races %0d", fifo_pushes,
             arrive_collisions, clear_races);
    $display("checks %0d, errors %0d, cycles %0d", checks, errors, cycle);
    if (latency_max > 16 || alarm_reports == 0 || power_alarms == 0 || wrapper_alarms != 3) begin
      errors++;
      $display("mismatch: alarm latency %0d over %0d reports", latency_max, alarm_reports);
    end
    if (errors == 0) begin
      $display("PASS err_log");
      $finish;
    end else begin
      $display("FAIL err_log: %0d errors", errors);
      $fatal(1, "err_log failed");
    end
  end

endmodule
