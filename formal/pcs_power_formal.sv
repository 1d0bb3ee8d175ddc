module pcs_power_formal
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 3
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic        [         NumBanks-1:0] ack_i,
    input power_want_e [         NumBanks-1:0] want_i,
    input logic        [PowerTimeoutWidth-1:0] power_timeout_i
);

  pcs_cfg_if cfg ();
  pcs_power_if #(.NumBanks(NumBanks)) power ();
  pcs_err_if err ();

  logic [NumBanks-1:0] req;
  logic [NumBanks-1:0] ret;
  logic                alarm;

  assign cfg.power_timeout = power_timeout_i;
  assign power.want = want_i;

  pcs_power #(
      .NumBanks(NumBanks)
  ) u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg           (cfg),
      .power         (power),
      .bank_pwr_req_o(req),
      .bank_pwr_ret_o(ret),
      .bank_pwr_ack_i(ack_i),
      .err           (err),
      .alarm_o       (alarm)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // the previous cycle, valid when no reset edge lies between
  logic                running_q = 1'b0;
  logic [NumBanks-1:0] req_q;
  logic [NumBanks-1:0] ret_q;
  logic [NumBanks-1:0] ack_sync_q;
  logic [NumBanks-1:0] fault_q;
  logic                boot_done_q;
  logic [NumBanks-1:0] reported_q;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni;
    req_q <= req;
    ret_q <= ret;
    ack_sync_q <= u_power.ack_sync;
    fault_q <= power.fault;
    boot_done_q <= power.boot_done;
    if (!rst_ni) begin
      reported_q <= '0;
    end else if (err.valid) begin
      reported_q <= reported_q | (NumBanks'(1) << err.mem);
    end
  end

  logic [NumBanks-1:0] report_now;

  assign report_now = err.valid ? (NumBanks'(1) << err.mem) : '0;

  always_comb begin
    if (rst_ni && running_q) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        // the request changes only when the synchronized acknowledge equals it
        assert (req[bank] == req_q[bank] || ack_sync_q[bank] == req_q[bank]);
        // the mode holds while the request or the acknowledge is high
        assert (ret[bank] == ret_q[bank] || (!req_q[bank] && !ack_sync_q[bank]));
        // the request never changes after a fault
        assert (req[bank] == req_q[bank] || !fault_q[bank]);
        // nor during the boot power phase
        assert (req[bank] == req_q[bank] || boot_done_q);
        assert (power.fault[bank] || !fault_q[bank]);
      end
      assert (power.boot_done || !boot_done_q);
    end
    if (rst_ni && started_q) begin
      assert (power.boot_done || req == '0);
      // one report per cycle, only for a bank with a fault, once
      assert ((u_power.grant & (u_power.grant - 1'b1)) == '0);
      assert (!err.valid || err.mem < NumBanks);
      assert ((report_now & (reported_q | ~power.fault)) == '0);
      // a fault is pending until it is reported
      assert ((power.fault & ~(u_power.pending_q | reported_q | report_now)) == '0);
      assert ((u_power.pending_q & ~power.fault) == '0);
      assert ((u_power.pending_q & (reported_q | report_now)) == '0);
      // the alarm while anything is pending
      assert (!(|u_power.pending_q) || alarm);
    end
  end

  // reachability within the boot power phase, for the cover run; the phase lasts 1,024
  // cycles unless every bank fails, which puts the handshakes after it beyond a cover depth
  always_comb begin
    if (rst_ni && running_q) begin
      cover (power.boot_done && !boot_done_q);
      cover (err.valid && err.syndrome == PowerErrBoot && err.mem == 2);
      cover ($countones(u_power.pending_q) == 2);
      cover (alarm && !err.valid);
    end
  end

endmodule
