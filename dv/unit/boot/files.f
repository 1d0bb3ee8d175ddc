rtl/pcs_pkg.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_repair_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_rowmap_if.sv
rtl/if/pcs_assign_if.sv
rtl/if/pcs_power_if.sv
rtl/pcs_boot_fuse.sv
rtl/pcs_boot_test.sv
rtl/pcs_boot_assign.sv
rtl/pcs_boot.sv
rtl/sva/pcs_boot_checker.sv
dv/unit/boot/tb_boot.sv
