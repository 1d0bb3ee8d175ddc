rtl/pcs_pkg.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_power_if.sv
rtl/if/pcs_err_if.sv
rtl/common/pcs_sync.sv
rtl/pcs_power.sv
rtl/sva/pcs_power_checker.sv
dv/unit/power/tb_power.sv
