module tb_safety #(
    parameter int RefWords = 4096
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] fault,
    input logic       irq
);
  import tb_pkg::*;

  localparam logic [1:0] CodeOk = 2'b01;
  localparam logic [1:0] CodeFault = 2'b10;

  longint change_cycle[$];
  logic [1:0] change_value[$];
  logic [1:0] last_value;
  int reset_run;
  longint release_cycle = -1;
  longint init_faults;
  longint changes;
  longint bad_codes;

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
      if (fault !== CodeOk && fault !== CodeFault) begin
        bad_codes++;
        tb_error($sformatf("fault_o shows the invalid code %b", fault));
      end
      if ($isunknown(irq)) begin
        tb_error("irq_o unknown");
      end
    end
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

  function automatic bit shows_fault();
    return last_value === CodeFault;
  endfunction

endmodule
