module pcs_regs_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumWrappers = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input wrap_cfg_t [MaxWrappers-1:0] shadow_wrap,
    input wrap_cfg_t [MaxWrappers-1:0] active_wrap,
    input logic [WrapGrantTimeoutWidth-1:0] shadow_timeout,
    input logic [WrapGrantTimeoutWidth-1:0] active_timeout
);

  // checking starts two cycles after the first reset edge; these flags need a start value
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  bit [1:0] past_valid = '0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
      past_valid <= '0;
    end else if (reset_seen) begin
      past_valid <= {past_valid[0], 1'b1};
    end
  end

  // a wrapper's values in force change only to what its shadow held two cycles before, the
  // commit's registered copy
  for (genvar number = 0; number < MaxWrappers; number++) begin : g_commit
    a_commit_from_shadow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid[1] && active_wrap[number] != $past(
        active_wrap[number]
    ) |-> active_wrap[number] == $past(
        shadow_wrap[number], 2
    ));
  end

  // wrappers beyond the build never hold a mode or a deadline, written or in force
  for (genvar number = NumWrappers; number < MaxWrappers; number++) begin : g_absent
    a_absent_shadow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_wrap[number] == '0);

    a_absent_in_force :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_wrap[number] == '0);
  end

  // a grant timeout of zero is stored as its reset value
  a_grant_timeout_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_timeout != '0);

  a_grant_timeout_in_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_timeout != '0);

endmodule

bind pcs_regs pcs_regs_checker #(
    .NumWrappers(NumWrappers)
) u_pcs_regs_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shadow_wrap   (shadow_q.wrap),
    .active_wrap   (active_global.wrap),
    .shadow_timeout(shadow_q.wrap_grant_timeout),
    .active_timeout(active_global.wrap_grant_timeout)
);
