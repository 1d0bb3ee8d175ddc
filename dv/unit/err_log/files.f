rtl/pcs_pkg.sv
rtl/common/pcs_fifo.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_log_if.sv
rtl/pcs_err_log.sv
rtl/sva/pcs_fifo_checker.sv
rtl/sva/pcs_err_log_checker.sv
dv/unit/err_log/tb_err_log.sv
