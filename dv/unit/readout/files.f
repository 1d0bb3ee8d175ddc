rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_syndrome.sv
rtl/common/pcs_secded_correct.sv
rtl/common/pcs_fifo.sv
rtl/if/pcs_job_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_ref_if.sv
rtl/if/pcs_err_if.sv
rtl/pcs_readout_plan.sv
rtl/pcs_readout.sv
rtl/sva/pcs_fifo_checker.sv
rtl/sva/pcs_readout_checker.sv
dv/unit/readout/tb_readout.sv
