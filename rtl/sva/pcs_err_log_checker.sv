module pcs_err_log_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumSources = 1
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      init_done_i,
    input logic                                                      power_alarm_i,
    input logic       [               1:0]                           fault_o,
    input logic                                                      irq_o,
    input logic       [    NumSources-1:0]                           report_valid_q,
    input err_class_e [    NumSources-1:0]                           report_class_q,
    input logic       [     NumAlarms-1:0]                           alarm_set,
    input logic       [     NumAlarms-1:0]                           alarm_status_q,
    input logic       [     NumAlarms-1:0]                           alarm_clear_q,
    input logic       [       NumIrqs-1:0]                           irq_status_q,
    input logic       [       NumIrqs-1:0]                           irq_clear_q,
    input logic       [       NumIrqs-1:0]                           irq_enable,
    input logic       [     NumAlarms-1:0]                           alarm_enable,
    input logic                                                      force_q,
    input logic       [ NumErrClasses-1:0]                           count_clear_q2,
    input logic       [ NumErrClasses-1:0][$clog2(NumSources+1)-1:0] increment_q,
    input logic       [ NumErrClasses-1:0][        CounterWidth-1:0] count_q,
    input logic       [  CounterWidth-1:0]                           lost_count_q,
    input logic       [    NumSources-1:0]                           hold_valid_q,
    input logic       [    NumSources-1:0]                           grant,
    input logic                                                      fifo_push,
    input logic                                                      fifo_full,
    input logic                                                      pop_q,
    input logic       [FifoCountWidth-1:0]                           fifo_count
);

  // outputs are undefined until the first reset edge, so checking starts after one.
  // these two checker flags need a start value because no reset has reached them yet.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  bit past_valid = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
    past_valid <= rst_ni && reset_seen;
  end

  // dual-rail output
  a_fault_legal :
  assert property (@(posedge clk_i) past_valid |-> fault_o inside {FaultCodeOk, FaultCodeFault});

  a_fault_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> fault_o == FaultCodeFault);

  a_fault_legal_in_reset :
  assert property (@(posedge clk_i) reset_seen |-> fault_o inside {FaultCodeOk, FaultCodeFault});

  a_fault_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |=> fault_o == FaultCodeFault);

  // an enabled alarm reaches the output one cycle after the registered report
  a_alarm_to_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|(alarm_set & alarm_enable)) |=> fault_o == FaultCodeFault);

  a_force_to_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      force_q && alarm_enable[AlarmForced] |=> fault_o == FaultCodeFault);

  a_fault_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid && fault_o == FaultCodeFault |->
      $past(
      !init_done_i || !rst_ni
  ) || (|(alarm_status_q & $past(
      alarm_enable
  ))));

  // sticky bits fall only when cleared
  for (genvar bit_index = 0; bit_index < NumAlarms; bit_index++) begin : g_alarm
    a_alarm_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $fell(
        alarm_status_q[bit_index]
    ) |-> $past(
        alarm_clear_q[bit_index]
    ));

    a_alarm_set_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alarm_set[bit_index] |=> alarm_status_q[bit_index]);
  end

  // a sticky alarm bit rises only from its own cause
  for (genvar bit_index = 0; bit_index < NumAlarms; bit_index++) begin : g_alarm_cause
    a_alarm_rise_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $rose(
        alarm_status_q[bit_index]
    ) |-> $past(
        alarm_set[bit_index]
    ));
  end

  // the power alarm is set two cycles after the power controller shows a pending error, and
  // reaches fault_o in the cycle after when enabled, well inside the 16-cycle alarm budget
  a_power_alarm_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_alarm_i |-> ##2 alarm_status_q[AlarmPower]);

  a_power_alarm_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_alarm_i ##1 alarm_enable[AlarmPower] |=> fault_o == FaultCodeFault);

  // wrapper read check and protocol reports share alarm bit 9, overdue reports set bit 10
  for (genvar source = 0; source < NumSources; source++) begin : g_wrap_alarm
    a_wrap_error_alarm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        report_valid_q[source] && report_class_q[source] inside {ErrWrapRead, ErrWrapProtocol}
        |=> alarm_status_q[AlarmWrapper]);

    a_wrap_overdue_alarm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        report_valid_q[source] && report_class_q[source] == ErrWrapOverdue
        |=> alarm_status_q[AlarmOverdue]);
  end

  for (genvar bit_index = 0; bit_index < NumIrqs; bit_index++) begin : g_irq
    a_irq_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $fell(
        irq_status_q[bit_index]
    ) |-> $past(
        irq_clear_q[bit_index]
    ));
  end

  a_irq_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid |=> irq_o == $past(
      |(irq_status_q & irq_enable)
  ));

  // counters only grow, unless cleared, and stay at saturation
  for (genvar k = 0; k < NumErrClasses; k++) begin : g_count
    a_count_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid && !count_clear_q2[k] |=> count_q[k] >= $past(
        count_q[k]
    ));

    a_count_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid && !count_clear_q2[k] && count_q[k] == '1 |=> count_q[k] == '1);
  end

  a_lost_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid |=> lost_count_q >= $past(
      lost_count_q
  ));

  // fifo: one grant, only to a full holding register, never a push into a full fifo
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  a_grant_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~hold_valid_q) == '0);

  a_grant_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|hold_valid_q) |-> (|grant));

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push && fifo_full |-> pop_q);

  a_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count <= FifoCountWidth'(FifoDepth));

  // every registered report adds one to exactly one class increment
  logic [31:0] increment_total;

  always_comb begin
    increment_total = '0;
    for (int k = 0; k < NumErrClasses; k++) begin
      increment_total += 32'(increment_q[k]);
    end
  end

  a_report_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid |=> increment_total == $past(
      32'($countones(report_valid_q))
  ));

endmodule

bind pcs_err_log pcs_err_log_checker #(
    .NumSources(NumSources)
) u_pcs_err_log_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (init_done_i),
    .power_alarm_i (power_alarm_i),
    .fault_o       (fault_o),
    .irq_o         (irq_o),
    .report_valid_q(report_valid_q),
    .report_class_q(report_class_q),
    .alarm_set     (alarm_set),
    .alarm_status_q(alarm_status_q),
    .alarm_clear_q (alarm_clear_q),
    .irq_status_q  (irq_status_q),
    .irq_clear_q   (irq_clear_q),
    .irq_enable    (log.irq_enable),
    .alarm_enable  (log.alarm_enable),
    .force_q       (force_q),
    .count_clear_q2(count_clear_q2),
    .increment_q   (increment_q),
    .count_q       (count_q),
    .lost_count_q  (lost_count_q),
    .hold_valid_q  (hold_valid_q),
    .grant         (grant),
    .fifo_push     (fifo_push),
    .fifo_full     (fifo_full),
    .pop_q         (pop_q),
    .fifo_count    (log.fifo_count)
);
