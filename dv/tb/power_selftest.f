+incdir+dv/tb
rtl/pcs_pkg.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
dv/tb/tb_pkg.sv
dv/tb/tb_power.sv
dv/tb/tb_power_selftest.sv
dv/model/pcs_secded.c
dv/model/pcs_model.c
dv/model/pcs_march_model.c
dv/model/pcs_boot_model.c
dv/model/pcs_hdr.c
dv/model/pcs_model_selftest.c
dv/model/pcs_wrap_model.c
dv/model/pcs_wrap_selftest.c
