rtl/pcs_pkg.sv
rtl/if/pcs_role_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_inject_if.sv
rtl/if/pcs_cam_if.sv
rtl/if/pcs_rowmap_if.sv
rtl/if/pcs_power_if.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/common/pcs_ram_1r1w.sv
rtl/pcs_bank_router_cam.sv
rtl/pcs_bank_router_port.sv
rtl/pcs_bank_router.sv
rtl/sva/pcs_bank_router_checker.sv
dv/unit/router/tb_router.sv
