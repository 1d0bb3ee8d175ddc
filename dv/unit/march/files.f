rtl/pcs_pkg.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_err_if.sv
rtl/common/pcs_ram_1r1w.sv
rtl/pcs_march.sv
rtl/sva/pcs_march_checker.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
dv/unit/march/tb_march_model_pkg.sv
dv/unit/march/tb_march.sv
