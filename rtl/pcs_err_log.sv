module pcs_err_log
  import pcs_pkg::*;
#(
    parameter int unsigned NumSources = MaxChannels + 6 + NumSpares
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_done_i,
    // a power error is pending in the power controller, registered there
    input  logic                   power_alarm_i,
           pcs_err_if.logger       report       [NumSources],
           pcs_log_if.logger       log,
    output logic             [1:0] fault_o,
    output logic                   irq_o
);

  localparam int unsigned SourceIndexWidth = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned IncWidth = $clog2(NumSources + 1);
  localparam int unsigned LostIncWidth = $clog2(NumSources + 2);
  localparam logic [CounterWidth-1:0] CounterMax = '1;

  typedef struct packed {
    err_class_e err_class;
    mem_id_t    mem;
    ref_addr_t  addr;
    check_t     syndrome;
  } record_t;

  localparam int unsigned RecordWidth = $bits(record_t);

  // report ports
  logic       [NumSources-1:0] in_valid;
  err_class_e [NumSources-1:0] in_class;
  record_t    [NumSources-1:0] in_record;

  for (genvar source = 0; source < NumSources; source++) begin : g_port
    assign in_valid[source] = report[source].valid;
    assign in_class[source] = report[source].err_class;
    assign in_record[source] = '{
            err_class: report[source].err_class,
            mem: report[source].mem,
            addr: report[source].addr,
            syndrome: report[source].syndrome
        };
  end

  // reports and controls are registered next to the logger, the controls with the
  // same delay as the reports so that a clear meets the reports of its own cycle
  logic       [   NumSources-1:0] report_valid_q;
  err_class_e [   NumSources-1:0] report_class_q;
  logic       [    NumAlarms-1:0] alarm_clear_q;
  logic       [      NumIrqs-1:0] irq_clear_q;
  logic       [NumErrClasses-1:0] count_clear_q;
  logic       [NumErrClasses-1:0] count_clear_q2;
  logic                           force_q;
  logic                           power_alarm_q;
  logic                           pop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid_q <= '0;
      alarm_clear_q  <= '0;
      irq_clear_q    <= '0;
      count_clear_q  <= '0;
      count_clear_q2 <= '0;
      force_q        <= 1'b0;
      power_alarm_q  <= 1'b0;
      pop_q          <= 1'b0;
    end else begin
      report_valid_q <= in_valid;
      alarm_clear_q  <= log.alarm_clear;
      irq_clear_q    <= log.irq_clear;
      count_clear_q  <= log.count_clear;
      count_clear_q2 <= count_clear_q;
      force_q        <= log.force_fault;
      power_alarm_q  <= power_alarm_i;
      pop_q          <= log.fifo_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    report_class_q <= in_class;
  end

  // class decode of the registered reports
  logic [NumErrClasses-1:0][NumSources-1:0] class_hit;

  always_comb begin
    class_hit = '0;
    for (int source = 0; source < NumSources; source++) begin
      if (report_valid_q[source]) begin
        class_hit[report_class_q[source]][source] = 1'b1;
      end
    end
  end

  // alarms
  logic [NumAlarms-1:0] alarm_set;
  logic [NumAlarms-1:0] alarm_status_q;
  logic [NumAlarms-1:0] alarm_next;

  always_comb begin
    alarm_set = '0;
    alarm_set[AlarmBankUe] = |class_hit[ErrBankUe];
    alarm_set[AlarmRefUe] = |class_hit[ErrRefUe];
    alarm_set[AlarmMarchFail] = |class_hit[ErrMarchFail];
    alarm_set[AlarmRetire] = |class_hit[ErrRetire];
    alarm_set[AlarmNoSpare] = |class_hit[ErrNoSpare];
    alarm_set[AlarmSignature] = |class_hit[ErrSignature];
    alarm_set[AlarmFuse] = |class_hit[ErrFuse];
    alarm_set[AlarmPower] = (|class_hit[ErrPower]) || power_alarm_q;
    alarm_set[AlarmForced] = force_q;
    alarm_set[AlarmWrapper] = |{class_hit[ErrWrapRead], class_hit[ErrWrapProtocol]};
    alarm_set[AlarmOverdue] = |class_hit[ErrWrapOverdue];
  end

  // a clear meeting a new cause leaves the bit set
  assign alarm_next = (alarm_status_q & ~alarm_clear_q) | alarm_set;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alarm_status_q <= '0;
    end else begin
      alarm_status_q <= alarm_next;
    end
  end

  // dual-rail fault output, fault while in reset and until initialization ends
  logic [1:0] fault_q;
  logic       fault_next;

  assign fault_next = !init_done_i || (|(alarm_next & log.alarm_enable));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_q <= FaultCodeFault;
    end else begin
      fault_q <= fault_next ? FaultCodeFault : FaultCodeOk;
    end
  end

  assign fault_o = fault_q;

  // per-class increments
  logic [NumErrClasses-1:0][IncWidth-1:0] increment_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      increment_q <= '0;
    end else begin
      for (int k = 0; k < NumErrClasses; k++) begin
        increment_q[k] <= IncWidth'($countones(class_hit[k]));
      end
    end
  end

  // saturating counters, a clear restarts from the increments of its own cycle. the add is split
  // at the width of the increment, so the upper part only takes a carry: its increment is built
  // beside the lower add, and the counter saturates when a carry meets an upper part of all ones
  localparam int unsigned UpperWidth = CounterWidth - IncWidth;

  logic [NumErrClasses-1:0][CounterWidth-1:0] count_q;
  logic [NumErrClasses-1:0][      IncWidth:0] lower_sum;
  logic [NumErrClasses-1:0][  UpperWidth-1:0] upper_plus_one;
  logic [NumErrClasses-1:0]                   upper_full;
  logic [NumErrClasses-1:0][CounterWidth-1:0] count_next;

  always_comb begin
    for (int k = 0; k < NumErrClasses; k++) begin
      lower_sum[k] = {1'b0, count_q[k][IncWidth-1:0]} + (IncWidth + 1)'(increment_q[k]);
      upper_plus_one[k] = count_q[k][CounterWidth-1:IncWidth] + 1'b1;
      upper_full[k] = &count_q[k][CounterWidth-1:IncWidth];
      if (count_clear_q2[k]) begin
        count_next[k] = CounterWidth'(increment_q[k]);
      end else if (!lower_sum[k][IncWidth]) begin
        count_next[k] = {count_q[k][CounterWidth-1:IncWidth], lower_sum[k][IncWidth-1:0]};
      end else if (upper_full[k]) begin
        count_next[k] = CounterMax;
      end else begin
        count_next[k] = {upper_plus_one[k], lower_sum[k][IncWidth-1:0]};
      end
    end
  end

  // threshold crossing, found from the registered count beside the sum: a counter below its
  // threshold has no upper bits set and cannot saturate, so the low bits and the increment suffice
  logic [NumErrClasses-1:0]                   count_low_below;
  logic [NumErrClasses-1:0][ThresholdWidth:0] count_low_sum;
  logic [NumErrClasses-1:0]                   count_reach;
  logic [NumErrClasses-1:0]                   clear_reach;
  logic [NumErrClasses-1:0]                   count_cross;

  always_comb begin
    for (int k = 0; k < NumErrClasses; k++) begin
      count_low_below[k] = (count_q[k][CounterWidth-1:ThresholdWidth] == '0) &&
          (count_q[k][ThresholdWidth-1:0] < log.threshold[k]);
      count_low_sum[k] = {1'b0, count_q[k][ThresholdWidth-1:0]} +
          (ThresholdWidth + 1)'(increment_q[k]);
      count_reach[k] = (count_low_sum[k] >= (ThresholdWidth + 1)'(log.threshold[k]));
      clear_reach[k] = (ThresholdWidth'(increment_q[k]) >= log.threshold[k]);
      count_cross[k] = (log.threshold[k] != '0) &&
          (count_clear_q2[k] ? clear_reach[k] : (count_low_below[k] && count_reach[k]));
    end
  end

  // the threshold crossing is registered apart from the counter to keep the add off the irq path
  logic [NumErrClasses-1:0] count_cross_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_cross_q <= '0;
    end else begin
      count_q <= count_next;
      count_cross_q <= count_cross;
    end
  end

  assign log.count = count_q;

  // holding registers, one per source
  logic    [NumSources-1:0] hold_valid_q;
  record_t [NumSources-1:0] hold_record_q;
  logic    [NumSources-1:0] grant;
  logic    [NumSources-1:0] arrive_lost;
  logic    [NumSources-1:0] hold_load;

  assign hold_load   = in_valid & (~hold_valid_q | grant);
  assign arrive_lost = in_valid & hold_valid_q & ~grant;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= (hold_valid_q & ~grant) | hold_load;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int source = 0; source < NumSources; source++) begin
      if (hold_load[source]) begin
        hold_record_q[source] <= in_record[source];
      end
    end
  end

  // round-robin pick of one holding register per cycle, starting after the last grant
  logic [SourceIndexWidth-1:0] next_source_q;
  logic [      NumSources-1:0] upper_valid;
  logic [SourceIndexWidth-1:0] pick;
  logic                        pick_valid;

  function automatic logic [SourceIndexWidth-1:0] lowest_set(logic [NumSources-1:0] bits);
    logic [SourceIndexWidth-1:0] index;
    index = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (bits[source]) begin
        index = SourceIndexWidth'(source);
      end
    end
    return index;
  endfunction

  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      upper_valid[source] = hold_valid_q[source] && (source >= int'(next_source_q));
    end
  end

  assign pick_valid = |hold_valid_q;
  assign pick = (|upper_valid) ? lowest_set(upper_valid) : lowest_set(hold_valid_q);

  always_comb begin
    grant = '0;
    if (pick_valid) begin
      grant[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_source_q <= '0;
    end else if (pick_valid) begin
      next_source_q <= (pick == SourceIndexWidth'(NumSources - 1)) ? '0 : pick + 1'b1;
    end
  end

  // fail-address fifo, a record that meets a full fifo is dropped
  logic    fifo_full;
  logic    fifo_empty;
  logic    fifo_push;
  logic    fifo_pop;
  logic    push_lost;
  record_t fifo_head;
  record_t push_record;

  assign fifo_push = pick_valid && (!fifo_full || pop_q);
  assign push_lost = pick_valid && fifo_full && !pop_q;
  assign fifo_pop  = pop_q && !fifo_empty;

  // one-hot select of the granted record
  always_comb begin
    push_record = '0;
    for (int source = 0; source < NumSources; source++) begin
      push_record |= grant[source] ? hold_record_q[source] : '0;
    end
  end

  pcs_fifo #(
      .Width(RecordWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .data_i (push_record),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .count_o(log.fifo_count)
  );

  assign log.fifo_full = fifo_full;
  assign log.fifo_empty = fifo_empty;
  assign log.head_class = fifo_empty ? ErrBankCe : fifo_head.err_class;
  assign log.head_mem = fifo_empty ? '0 : fifo_head.mem;
  assign log.head_addr = fifo_empty ? '0 : fifo_head.addr;
  assign log.head_syndrome = fifo_empty ? '0 : fifo_head.syndrome;

  // lost reports, counted a cycle later; they are added up before the register, so that the
  // counter add starts from it
  logic [LostIncWidth-1:0] lost_increment_q;
  logic [LostIncWidth-1:0] lost_increment;
  logic [  CounterWidth:0] lost_sum;
  logic [CounterWidth-1:0] lost_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_increment_q <= '0;
    end else begin
      lost_increment_q <= LostIncWidth'($countones({push_lost, arrive_lost}));
    end
  end

  assign lost_increment = lost_increment_q;
  assign lost_sum = {1'b0, lost_count_q} + (CounterWidth + 1)'(lost_increment);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
    end else begin
      lost_count_q <= lost_sum[CounterWidth] ? CounterMax : lost_sum[CounterWidth-1:0];
    end
  end

  assign log.fifo_lost = lost_count_q;

  // interrupts
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_status_q;
  logic               irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqAlarm] = |(alarm_set & (~alarm_status_q | alarm_clear_q) & log.alarm_enable);
    irq_set[IrqOverrun] = |class_hit[ErrOverrun];
    irq_set[IrqThreshold] = |count_cross_q;
    irq_set[IrqFifo] = fifo_push;
    irq_set[IrqLost] = lost_increment != '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_q) | irq_set;
      irq_q <= |(irq_status_q & log.irq_enable);
    end
  end

  assign log.alarm_status = alarm_status_q;
  assign log.irq_status = irq_status_q;
  assign irq_o = irq_q;

endmodule
