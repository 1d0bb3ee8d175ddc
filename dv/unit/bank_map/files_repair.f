rtl/pcs_pkg.sv
rtl/if/pcs_slot_if.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_role_if.sv
rtl/if/pcs_assign_if.sv
rtl/if/pcs_job_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_repair_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_power_if.sv
rtl/common/pcs_fifo.sv
rtl/pcs_bank_map_search.sv
rtl/pcs_bank_map_jobs.sv
rtl/pcs_bank_map_report.sv
rtl/pcs_bank_map_tests.sv
rtl/pcs_bank_map_power.sv
rtl/pcs_bank_map_slots.sv
rtl/pcs_bank_map.sv
rtl/sva/pcs_bank_map_checker.sv
rtl/sva/pcs_bank_map_spare_checker.sv
dv/unit/bank_map/tb_bank_map_power_stub.sv
dv/unit/bank_map/tb_bank_map.sv
dv/unit/bank_map/tb_bank_map_repair.sv
