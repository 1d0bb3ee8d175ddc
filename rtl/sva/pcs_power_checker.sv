module pcs_power_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 34
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic         [NumBanks-1:0] req,
    input logic         [NumBanks-1:0] ret,
    input logic         [NumBanks-1:0] ack_sync,
    input logic         [NumBanks-1:0] fault,
    input logic         [NumBanks-1:0] dead,
    input logic                        boot_done,
    input power_state_e [NumBanks-1:0] state,
    input logic         [NumBanks-1:0] on,
    input logic         [NumBanks-1:0] pending,
    input logic         [NumBanks-1:0] grant,
    input logic                        err_valid,
    input err_class_e                  err_class,
    input mem_id_t                     err_mem,
    input ref_addr_t                   err_addr,
    input check_t                      err_syndrome,
    input logic                        alarm_o
);

  localparam mem_id_t BankLimit = mem_id_t'(NumBanks);
  localparam int unsigned BankIndexWidth = (NumBanks > 1) ? $clog2(NumBanks) : 1;

  logic [BankIndexWidth-1:0] err_bank;
  assign err_bank = err_mem[BankIndexWidth-1:0];

  // checking starts after the first reset edge; these flags need a start value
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

  // banks reported since reset
  logic [NumBanks-1:0] reported_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else if (err_valid && err_mem < BankLimit) begin
      reported_q[err_bank] <= 1'b1;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    // handshake
    a_req_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $changed(
        req[bank]
    ) |-> $past(
        ack_sync[bank] == req[bank]
    ));

    a_ret_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req[bank] || ack_sync[bank] |=> $stable(
        ret[bank]
    ));

    a_ret_with_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $changed(
        ret[bank]
    ) |-> $rose(
        req[bank]
    ));

    // errors freeze the request until reset
    a_fault_frozen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault[bank] |=> $stable(req[bank]));

    a_fault_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault[bank] |=> fault[bank]);

    a_dead_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dead[bank] |-> fault[bank] && !req[bank]);

    // boot power phase
    a_boot_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reset_seen && !boot_done |-> !req[bank]);

    a_dead_in_boot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && $rose(
        dead[bank]
    ) |-> $past(
        !boot_done
    ));

    // views
    a_on_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        on[bank] |-> state[bank] == PowerOn && !fault[bank]);

    a_state_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid |-> req[bank] == (state[bank] inside {PowerEntering, PowerOff}));

    // the bank map takes a spare for an exchange only while it shows on, so on must fall in the
    // cycle in which the request rises
    a_on_request_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req[bank] |-> !on[bank]);

    // every error is held until reported, and reported once
    a_pending_faulted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending[bank] |-> fault[bank]);

    a_fault_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fault[bank] |-> pending[bank] || reported_q[bank] || (err_valid && err_mem == bank));
  end

  // one report per cycle, lowest pending bank
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  a_grant_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~pending) == '0);

  a_grant_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|pending) |-> (|grant));

  a_report_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid |-> err_class == ErrPower && err_addr == '0 && err_mem < BankLimit &&
      err_syndrome inside {PowerErrTimeoutEnter, PowerErrTimeoutLeave, PowerErrRiseOn,
                           PowerErrFallOff, PowerErrBoot});

  a_report_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid && err_mem < BankLimit |-> !reported_q[err_bank] && fault[err_bank]);

  a_report_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid && err_mem < BankLimit && err_syndrome == PowerErrBoot |-> dead[err_bank]);

  // alarm
  a_alarm_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|pending) |-> alarm_o);

  a_alarm_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid && alarm_o |-> (|pending) || $past(
      |pending
  ));

  a_boot_done_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boot_done |=> boot_done);

endmodule

bind pcs_power pcs_power_checker #(
    .NumBanks(NumBanks)
) u_pcs_power_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req         (req_q),
    .ret         (ret_q),
    .ack_sync    (ack_sync),
    .fault       (fault_q),
    .dead        (dead_q),
    .boot_done   (boot_done_q),
    .state       (state_q),
    .on          (on_q),
    .pending     (pending_q),
    .grant       (grant),
    .err_valid   (err.valid),
    .err_class   (err.err_class),
    .err_mem     (err.mem),
    .err_addr    (err.addr),
    .err_syndrome(err.syndrome),
    .alarm_o     (alarm_o)
);
