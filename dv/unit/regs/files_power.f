rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_enc.sv
rtl/common/pcs_fifo.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_inject_if.sv
rtl/if/pcs_log_if.sv
rtl/if/pcs_role_if.sv
rtl/if/pcs_power_if.sv
rtl/if/pcs_rowmap_if.sv
rtl/if/pcs_stat_if.sv
rtl/if/pcs_ref_if.sv
rtl/if/pcs_wrap_if.sv
rtl/if/pcs_err_if.sv
rtl/pcs_regs_pkg.sv
rtl/pcs_regs_commit.sv
rtl/pcs_regs_view.sv
rtl/pcs_regs.sv
rtl/pcs_err_log.sv
rtl/sva/pcs_fifo_checker.sv
rtl/sva/pcs_err_log_checker.sv
rtl/sva/pcs_regs_checker.sv
dv/unit/regs/tb_regs_power.sv
