module pcs_power
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 34
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
           pcs_cfg_if.power                  cfg,
           pcs_power_if.power                power,
    output logic              [NumBanks-1:0] bank_pwr_req_o,
    output logic              [NumBanks-1:0] bank_pwr_ret_o,
    input  logic              [NumBanks-1:0] bank_pwr_ack_i,
           pcs_err_if.source                 err,
    output logic                             alarm_o
);

  localparam int unsigned ReasonWidth = 3;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned IncrementWidth = $clog2(NumBanks + 1);
  localparam logic [CountWidth-1:0] CountMax = '1;

  // counters for the registers
  localparam int unsigned CountGatings = 0;
  localparam int unsigned CountWakes = 1;
  localparam int unsigned CountErrors = 2;
  localparam int unsigned NumCounts = 3;

  // the boot window shares the timeout counter and ends when it reaches zero; it starts one
  // below the window because the first cycle after reset already counts, and two below at
  // a change of the acknowledge, whose cycle is the first of the new run
  localparam logic [PowerTimeoutWidth-1:0] BootWindowStart = PowerTimeoutReset - 1;
  localparam logic [PowerTimeoutWidth-1:0] BootWindowRestart = PowerTimeoutReset - 2;

  typedef logic [ReasonWidth-1:0] reason_t;

  function automatic power_state_e state_of(logic request, logic acknowledge);
    if (acknowledge) return request ? PowerOff : PowerLeaving;
    return request ? PowerEntering : PowerOn;
  endfunction

  // acknowledge synchronizer
  logic [NumBanks-1:0] ack_sync;

  pcs_sync #(
      .Width(NumBanks)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (bank_pwr_ack_i),
      .q_o   (ack_sync)
  );

  // timeout in force, values below the minimum act as the minimum
  logic [PowerTimeoutWidth-1:0] timeout_limit;

  assign timeout_limit = (cfg.power_timeout < PowerTimeoutMin) ?
      PowerTimeoutMin : cfg.power_timeout;

  // per-bank state
  logic                                          boot_done_q;
  logic    [NumBanks-1:0]                        ack_prev_q;
  logic    [NumBanks-1:0]                        settled_q;
  logic    [NumBanks-1:0]                        req_q;
  logic    [NumBanks-1:0]                        ret_q;
  logic    [NumBanks-1:0][PowerTimeoutWidth-1:0] count_q;
  logic    [NumBanks-1:0]                        rose_q;
  logic    [NumBanks-1:0]                        fault_q;
  logic    [NumBanks-1:0]                        dead_q;
  logic    [NumBanks-1:0]                        pending_q;
  reason_t [NumBanks-1:0]                        reason_q;

  logic    [NumBanks-1:0]                        ack_change;
  logic    [NumBanks-1:0]                        settled;
  logic    [NumBanks-1:0]                        count_zero;
  logic    [NumBanks-1:0]                        boot_dead;
  logic    [NumBanks-1:0]                        boot_ready;
  logic    [NumBanks-1:0]                        spurious;
  logic    [NumBanks-1:0]                        timeout;
  logic    [NumBanks-1:0]                        detect;
  reason_t [NumBanks-1:0]                        detect_reason;
  logic    [NumBanks-1:0]                        want_change;
  logic    [NumBanks-1:0]                        toggle;
  logic    [NumBanks-1:0]                        req_rise;
  logic    [NumBanks-1:0]                        req_fall;
  logic    [NumBanks-1:0]                        req_next;
  logic    [NumBanks-1:0]                        ret_next;
  logic    [NumBanks-1:0]                        fault_next;
  logic    [NumBanks-1:0][PowerTimeoutWidth-1:0] count_next;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      ack_change[bank] = ack_sync[bank] ^ ack_prev_q[bank];
      settled[bank] = (ack_sync[bank] == req_q[bank]);
      count_zero[bank] = (count_q[bank] == '0);

      // boot power phase: one rise is followed until it falls, a second rise or a run of
      // the window high is a dead bank, and a run of the window low is ready
      boot_dead[bank] = !boot_done_q && !fault_q[bank] &&
          ((ack_change[bank] && ack_sync[bank] && rose_q[bank]) ||
           (!ack_change[bank] && ack_sync[bank] && count_zero[bank]));
      boot_ready[bank] = fault_q[bank] || boot_dead[bank] ||
          (!ack_change[bank] && !ack_sync[bank] && count_zero[bank]);

      // handshake errors after the boot phase
      spurious[bank] = boot_done_q && !fault_q[bank] && ack_change[bank] && settled_q[bank];
      timeout[bank] = boot_done_q && !fault_q[bank] && !spurious[bank] && !settled[bank] &&
          count_zero[bank];
      detect[bank] = boot_dead[bank] || spurious[bank] || timeout[bank];
      if (boot_dead[bank]) begin
        detect_reason[bank] = ReasonWidth'(PowerErrBoot);
      end else if (spurious[bank]) begin
        detect_reason[bank] = ack_sync[bank] ? ReasonWidth'(PowerErrRiseOn) :
            ReasonWidth'(PowerErrFallOff);
      end else begin
        detect_reason[bank] = req_q[bank] ? ReasonWidth'(PowerErrTimeoutEnter) :
            ReasonWidth'(PowerErrTimeoutLeave);
      end

      // request, changed only once settled and never after an error
      want_change[bank] = req_q[bank] ? (power.want[bank] == WantOn) : (power.want[bank] != WantOn);
      toggle[bank] = boot_done_q && !fault_q[bank] && !spurious[bank] && settled[bank] &&
          want_change[bank];
      req_rise[bank] = toggle[bank] && !req_q[bank];
      req_fall[bank] = toggle[bank] && req_q[bank];
      req_next[bank] = req_q[bank] ^ toggle[bank];
      ret_next[bank] = req_rise[bank] ? (power.want[bank] == WantRetain) : ret_q[bank];
      fault_next[bank] = fault_q[bank] || detect[bank];

      // window count in the boot phase, timeout from the request edge afterwards
      if (!boot_done_q && ack_change[bank]) begin
        count_next[bank] = BootWindowRestart;
      end else if (toggle[bank]) begin
        count_next[bank] = timeout_limit;
      end else if (count_zero[bank]) begin
        count_next[bank] = '0;
      end else begin
        count_next[bank] = count_q[bank] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boot_done_q <= 1'b0;
      ack_prev_q <= '0;
      settled_q <= '1;
      req_q <= '0;
      ret_q <= '0;
      count_q <= {NumBanks{BootWindowStart}};
      rose_q <= '0;
      fault_q <= '0;
      dead_q <= '0;
    end else begin
      boot_done_q <= boot_done_q || (&boot_ready);
      ack_prev_q <= ack_sync;
      settled_q <= settled;
      req_q <= req_next;
      ret_q <= ret_next;
      count_q <= count_next;
      rose_q <= rose_q | (ack_change & ack_sync & {NumBanks{!boot_done_q}});
      fault_q <= fault_next;
      dead_q <= dead_q | boot_dead;
    end
  end

  assign bank_pwr_req_o = req_q;
  assign bank_pwr_ret_o = ret_q;

  // views for the other units: the request as it leaves, the acknowledge as synchronized
  power_state_e [NumBanks-1:0] state_q;
  logic         [NumBanks-1:0] on_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= {NumBanks{PowerOn}};
      on_q <= '1;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        state_q[bank] <= state_of(req_next[bank], ack_sync[bank]);
      end
      on_q <= ~req_next & ~ack_sync & ~fault_next;
    end
  end

  assign power.state = state_q;
  assign power.ret = ret_q;
  assign power.on = on_q;
  assign power.fault = fault_q;
  assign power.boot_done = boot_done_q;
  assign power.boot_dead = dead_q;

  // pending errors, reported lowest bank first, one per cycle
  logic     [NumBanks-1:0] grant;
  bank_id_t                grant_bank;
  reason_t                 grant_reason;

  always_comb begin
    logic pending_below;
    pending_below = 1'b0;
    grant = '0;
    grant_bank = '0;
    grant_reason = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      grant[bank]   = pending_q[bank] && !pending_below;
      pending_below = pending_below || pending_q[bank];
      if (grant[bank]) begin
        grant_bank   = grant_bank | BankIdWidth'(bank);
        grant_reason = grant_reason | reason_q[bank];
      end
    end
  end

  logic     err_valid_q;
  bank_id_t err_bank_q;
  reason_t  err_reason_q;
  logic     alarm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      err_valid_q <= 1'b0;
      alarm_q <= 1'b0;
    end else begin
      pending_q <= (pending_q & ~grant) | detect;
      err_valid_q <= |pending_q;
      alarm_q <= (|pending_q) || (|detect);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (detect[bank]) begin
        reason_q[bank] <= detect_reason[bank];
      end
    end
    err_bank_q   <= grant_bank;
    err_reason_q <= grant_reason;
  end

  assign err.valid = err_valid_q;
  assign err.err_class = ErrPower;
  assign err.mem = mem_id_t'(err_bank_q);
  assign err.addr = '0;
  assign err.syndrome = check_t'(err_reason_q);
  assign alarm_o = alarm_q;

  // counts: per-cycle totals registered ahead of the saturating add
  logic [NumCounts-1:0][  NumBanks-1:0] count_events;
  logic [NumCounts-1:0][CountWidth-1:0] count_totals;

  assign count_events[CountGatings] = req_rise;
  assign count_events[CountWakes]   = req_fall;
  assign count_events[CountErrors]  = detect;

  for (genvar kind = 0; kind < NumCounts; kind++) begin : g_count
    logic [IncrementWidth-1:0] increment_q;
    logic [    CountWidth-1:0] total_q;
    logic [      CountWidth:0] total_sum;

    assign total_sum = {1'b0, total_q} + (CountWidth + 1)'(increment_q);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        increment_q <= '0;
        total_q <= '0;
      end else begin
        increment_q <= IncrementWidth'($countones(count_events[kind]));
        total_q <= total_sum[CountWidth] ? CountMax : total_sum[CountWidth-1:0];
      end
    end

    assign count_totals[kind] = total_q;
  end

  assign power.gatings = count_totals[CountGatings];
  assign power.wakes   = count_totals[CountWakes];
  assign power.errors  = count_totals[CountErrors];

endmodule
