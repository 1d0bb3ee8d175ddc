[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top pcs_bank_map_formal pcs_pkg.sv pcs_repair_if.sv pcs_slot_if.sv pcs_cfg_if.sv pcs_role_if.sv pcs_assign_if.sv pcs_job_if.sv pcs_test_if.sv pcs_err_if.sv pcs_power_if.sv pcs_fifo.sv pcs_bank_map_search.sv pcs_bank_map_jobs.sv pcs_bank_map_report.sv pcs_bank_map_tests.sv pcs_bank_map_power.sv pcs_bank_map_slots.sv pcs_bank_map.sv pcs_bank_map_formal.sv
prep -top pcs_bank_map_formal
# the arming search is left free, which covers any choice of victim
cutpoint w:u_map.u_power.search_found w:u_map.u_power.search_bank
# so are the spare choice and the pace, which covers any spare and any arming time
cutpoint w:u_map.u_power.spare_found w:u_map.u_power.spare_bank w:u_map.u_power.pace_expired_q
opt_clean

[files]
../rtl/pcs_pkg.sv
../rtl/if/pcs_repair_if.sv
../rtl/if/pcs_slot_if.sv
../rtl/if/pcs_cfg_if.sv
../rtl/if/pcs_role_if.sv
../rtl/if/pcs_assign_if.sv
../rtl/if/pcs_job_if.sv
../rtl/if/pcs_test_if.sv
../rtl/if/pcs_err_if.sv
../rtl/if/pcs_power_if.sv
../rtl/common/pcs_fifo.sv
../rtl/pcs_bank_map_search.sv
../rtl/pcs_bank_map_jobs.sv
../rtl/pcs_bank_map_report.sv
../rtl/pcs_bank_map_tests.sv
../rtl/pcs_bank_map_power.sv
../rtl/pcs_bank_map_slots.sv
../rtl/pcs_bank_map.sv
pcs_bank_map_formal.sv
