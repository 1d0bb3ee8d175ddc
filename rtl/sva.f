rtl/sva/pcs_accum_checker.sv
rtl/sva/pcs_accum_map_checker.sv
rtl/sva/pcs_bank_map_checker.sv
rtl/sva/pcs_bank_map_spare_checker.sv
rtl/sva/pcs_bank_router_checker.sv
rtl/sva/pcs_fifo_checker.sv
rtl/sva/pcs_march_checker.sv
rtl/sva/pcs_readout_checker.sv
rtl/sva/pcs_ref_store_checker.sv
rtl/sva/pcs_err_log_checker.sv
rtl/sva/pcs_regs_checker.sv
rtl/sva/pcs_repair_checker.sv
rtl/sva/pcs_ref_segment_checker.sv
rtl/sva/pcs_tte_checker.sv
rtl/sva/pcs_boot_checker.sv
rtl/sva/pcs_power_checker.sv
rtl/sva/pcs_mem_wrapper_checker.sv
rtl/sva/pcs_wrap_test_checker.sv
