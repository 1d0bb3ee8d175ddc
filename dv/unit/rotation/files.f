rtl/pcs_pkg.sv
rtl/if/pcs_slot_if.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_role_if.sv
rtl/if/pcs_assign_if.sv
rtl/if/pcs_job_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_repair_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_inject_if.sv
rtl/if/pcs_cam_if.sv
rtl/if/pcs_rowmap_if.sv
rtl/if/pcs_power_if.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/common/pcs_fifo.sv
rtl/common/pcs_ram_1r1w.sv
rtl/common/pcs_sync.sv
rtl/pcs_bank_map_search.sv
rtl/pcs_bank_map_jobs.sv
rtl/pcs_bank_map_report.sv
rtl/pcs_bank_map_tests.sv
rtl/pcs_bank_map_power.sv
rtl/pcs_bank_map_slots.sv
rtl/pcs_bank_map.sv
rtl/pcs_power.sv
rtl/pcs_bank_router_cam.sv
rtl/pcs_bank_router_port.sv
rtl/pcs_bank_router.sv
rtl/pcs_march.sv
rtl/pcs_repair.sv
rtl/sva/pcs_bank_map_checker.sv
rtl/sva/pcs_bank_map_spare_checker.sv
rtl/sva/pcs_power_checker.sv
rtl/sva/pcs_bank_router_checker.sv
rtl/sva/pcs_march_checker.sv
rtl/sva/pcs_repair_checker.sv
dv/unit/rotation/tb_rotation.sv
