module tb_safety #(
    parameter int RefWords = 4096
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] fault,
    input logic       irq,
    input logic       boot_done
);
  import tb_pkg::*;

  localparam logic [1:0] CodeOk = 2'b01;
  localparam logic [1:0] CodeFault = 2'b10;

  longint change_cycle[$];
  logic [1:0] change_value[$];
  logic [1:0] last_value;
  longint irq_change_cycle[$];
  logic irq_change_value[$];
  logic last_irq;
  int reset_run;
  longint release_cycle = -1;
  longint init_faults;
  longint changes;
  longint bad_codes;
  longint boot_ok_cycle = -1;
  logic last_boot_done;

  // a valid dual-rail code after the first reset cycle, the fault code during reset
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_run++;
      if (reset_run > 1 && fault !== CodeFault) begin
        tb_error($sformatf("fault_o is %b in reset, expected %b", fault, CodeFault));
      end
      if (reset_run > 1 && irq !== 1'b0) begin
        tb_error("irq_o high in reset");
      end
    end else begin
      if (reset_run > 0) begin
        release_cycle = cycle;
        boot_ok_cycle = -1;
      end
      reset_run = 0;
      // initialization clears the reference store one word per cycle, with the fault code shown
      if (release_cycle >= 0 && cycle - release_cycle < RefWords - 2 && fault !== CodeFault) begin
        init_faults++;
        if (init_faults <= 3) begin
          tb_error($sformatf(
                   "fault_o is %b %0d cycles after reset, during initialization",
                   fault,
                   cycle - release_cycle
                   ));
        end
      end
      // the fault code stays until boot is done; a fault_o change may lead boot_done_o by two cycles
      if (boot_done !== 1'b1 && fault === CodeOk && boot_ok_cycle < 0) begin
        boot_ok_cycle = cycle;
      end
      if (boot_done === 1'b1 && last_boot_done !== 1'b1 && boot_ok_cycle >= 0 &&
          boot_ok_cycle < cycle - 2) begin
        tb_error($sformatf(
                 "fault_o showed no fault in cycle %0d, during boot, before boot_done_o rose in %0d",
                 boot_ok_cycle,
                 cycle
                 ));
      end
      if (fault !== CodeOk && fault !== CodeFault) begin
        bad_codes++;
        tb_error($sformatf("fault_o shows the invalid code %b", fault));
      end
      if ($isunknown(irq)) begin
        tb_error("irq_o unknown");
      end
    end
    last_boot_done = boot_done;
    if (fault !== last_value) begin
      change_cycle.push_back(cycle);
      change_value.push_back(fault);
      last_value = fault;
      changes++;
      if (change_cycle.size() > 4096) begin
        void'(change_cycle.pop_front());
        void'(change_value.pop_front());
      end
    end
    if (irq !== last_irq) begin
      irq_change_cycle.push_back(cycle);
      irq_change_value.push_back(irq);
      last_irq = irq;
      if (irq_change_cycle.size() > 4096) begin
        void'(irq_change_cycle.pop_front());
        void'(irq_change_value.pop_front());
      end
    end
  end

  // the fault code seen at the rising edge that closes cycle at
  function automatic logic [1:0] value_at(longint at);
    logic [1:0] value = 2'bxx;
    foreach (change_cycle[index]) begin
      if (change_cycle[index] <= at) begin
        value = change_value[index];
      end
    end
    return value;
  endfunction

  // first cycle at or after from that showed the fault code, or -1
  function automatic longint fault_from(longint from);
    if (value_at(from) === CodeFault) begin
      return from;
    end
    foreach (change_cycle[index]) begin
      if (change_cycle[index] > from && change_value[index] === CodeFault) begin
        return change_cycle[index];
      end
    end
    return -1;
  endfunction

  // first stretch at or after from with the fault code (irq_line 0) or irq_o high (irq_line 1):
  // its first cycle and its length, -1 for a stretch still running; start -1 if none
  function automatic void stretch_after(input longint from, input bit irq_line,
                                        output longint start, output longint length);
    longint times[$];
    bit active[$];
    bit active_from = 1'b0;
    start  = -1;
    length = -1;
    if (irq_line) begin
      foreach (irq_change_cycle[index]) begin
        times.push_back(irq_change_cycle[index]);
        active.push_back(irq_change_value[index] === 1'b1);
      end
    end else begin
      foreach (change_cycle[index]) begin
        times.push_back(change_cycle[index]);
        active.push_back(change_value[index] === CodeFault);
      end
    end
    foreach (times[index]) begin
      if (times[index] <= from) begin
        active_from = active[index];
      end
    end
    if (active_from) begin
      start = from;
    end
    foreach (times[index]) begin
      if (times[index] <= from) begin
        continue;
      end
      if (start < 0 && active[index]) begin
        start = times[index];
      end else if (start >= 0 && !active[index]) begin
        length = times[index] - start;
        return;
      end
    end
  endfunction

  function automatic bit shows_fault();
    return last_value === CodeFault;
  endfunction

  // first cycle at or after from that showed the no-fault code, or -1
  function automatic longint ok_from(longint from);
    if (value_at(from) === CodeOk) begin
      return from;
    end
    foreach (change_cycle[index]) begin
      if (change_cycle[index] > from && change_value[index] === CodeOk) begin
        return change_cycle[index];
      end
    end
    return -1;
  endfunction

  // Alarm latency at fault_o for any test. The caller names the cycle of the cause (the cycle
  // whose closing edge takes the failing value or decision) and a cause name; alarm_latency
  // waits until fault_o shows the fault code or the budget has passed, returns the cycles from
  // the cause to the first cycle with the fault code (-1 for none) and fails the test beyond
  // the budget. It also fails when fault_o showed the fault code in the cycle before the cause,
  // because such an alarm cannot be timed at the pin, so clear the alarms first.
  // alarm_summary prints one line per cause name with the count and the lowest and highest
  // latency measured.
  localparam int AlarmBudget = 16;

  string latency_names[$];
  int latency_count[string];
  int latency_over[string];
  longint latency_low[string];
  longint latency_high[string];
  int latency_budget[string];

  function automatic void record_latency(string what, longint latency, int budget);
    if (!latency_count.exists(what)) begin
      latency_names.push_back(what);
      latency_count[what] = 0;
      latency_over[what] = 0;
      latency_low[what] = latency;
      latency_high[what] = latency;
      latency_budget[what] = budget;
    end
    latency_count[what]++;
    if (latency < 0 || latency > budget) begin
      latency_over[what]++;
    end
    if (latency >= 0 && (latency_low[what] < 0 || latency < latency_low[what])) begin
      latency_low[what] = latency;
    end
    if (latency < 0 || (latency_high[what] >= 0 && latency > latency_high[what])) begin
      latency_high[what] = latency;
    end
  endfunction

  task automatic alarm_latency(input longint cause, input string what, output longint latency,
                               input int budget = AlarmBudget);
    longint seen = -1;
    latency = -1;
    if (cause < 0) begin
      tb_error($sformatf("%s: no cause cycle to time the alarm from", what));
      record_latency(what, -1, budget);
      return;
    end
    while (cycle < cause) begin
      @(negedge clk);
    end
    if (value_at(cause - 1) === CodeFault) begin
      tb_error($sformatf(
               "%s: fault_o showed the fault code before the cause in cycle %0d, so it cannot be timed",
               what,
               cause
               ));
      record_latency(what, -1, budget);
      return;
    end
    while (cycle <= cause + budget && seen < 0) begin
      @(negedge clk);
      seen = fault_from(cause);
    end
    latency = seen < 0 ? -1 : seen - cause;
    record_latency(what, latency, budget);
    $display("alarm latency at fault_o, %s: cause in cycle %0d, %0d cycles (budget %0d)", what,
             cause, latency, budget);
    if (seen < 0) begin
      tb_error($sformatf(
               "%s: fault_o showed no fault within %0d cycles of cycle %0d", what, budget, cause));
    end else if (latency > budget) begin
      tb_error($sformatf(
               "%s: fault_o after %0d cycles, beyond the budget of %0d", what, latency, budget));
    end
  endtask

  function automatic void alarm_summary(string prefix);
    foreach (latency_names[index]) begin
      string what = latency_names[index];
      $display("%s: alarm latency at fault_o, %s: %0d measured, %0d to %0d cycles, budget %0d, %0s",
               prefix, what, latency_count[what], latency_low[what], latency_high[what],
               latency_budget[what], latency_over[what] == 0 ? "met" : "MISSED");
    end
  endfunction

endmodule
