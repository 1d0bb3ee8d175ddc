rtl/pcs_pkg.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_err_if.sv
rtl/pcs_march.sv
rtl/sva/pcs_march_checker.sv
dv/unit/march/tb_march_wrap_model_pkg.sv
dv/unit/march/tb_march_wrap.sv
dv/model/pcs_secded.c
dv/model/pcs_model.c
dv/model/pcs_march_model.c
dv/model/pcs_boot_model.c
dv/model/pcs_hdr.c
dv/model/pcs_wrap_model.c
