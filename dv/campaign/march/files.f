rtl/pcs_pkg.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_role_if.sv
rtl/if/pcs_inject_if.sv
rtl/if/pcs_cam_if.sv
rtl/if/pcs_rowmap_if.sv
rtl/if/pcs_power_if.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/common/pcs_ram_1r1w.sv
rtl/pcs_march.sv
rtl/pcs_bank_router_cam.sv
rtl/pcs_bank_router_port.sv
rtl/pcs_bank_router.sv
rtl/sva/pcs_march_checker.sv
rtl/sva/pcs_bank_router_checker.sv
dv/campaign/march/tb_march_campaign.sv
dv/model/pcs_secded.c
dv/model/pcs_model.c
dv/model/pcs_hdr.c
dv/model/pcs_march_model.c
dv/model/pcs_boot_model.c
