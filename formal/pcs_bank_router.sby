[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top pcs_bank_router_formal pcs_pkg.sv pcs_role_if.sv pcs_power_if.sv pcs_bank_if.sv pcs_inject_if.sv pcs_cam_if.sv pcs_rowmap_if.sv pcs_bank_router_formal_cell.sv pcs_ram_1r1w.sv pcs_bank_router_cam.sv pcs_bank_router_port.sv pcs_bank_router.sv pcs_bank_router_formal.sv
prep -top pcs_bank_router_formal

[files]
../rtl/pcs_pkg.sv
../rtl/if/pcs_role_if.sv
../rtl/if/pcs_power_if.sv
../rtl/if/pcs_bank_if.sv
../rtl/if/pcs_inject_if.sv
../rtl/if/pcs_cam_if.sv
../rtl/if/pcs_rowmap_if.sv
pcs_bank_router_formal_cell.sv
../rtl/common/pcs_ram_1r1w.sv
../rtl/pcs_bank_router_cam.sv
../rtl/pcs_bank_router_port.sv
../rtl/pcs_bank_router.sv
pcs_bank_router_formal.sv
