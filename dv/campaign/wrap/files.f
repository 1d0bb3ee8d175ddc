rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_enc.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/common/pcs_ram_1r1w.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_ref_if.sv
rtl/if/pcs_seg_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_wrap_if.sv
rtl/pcs_march.sv
rtl/pcs_tte.sv
rtl/pcs_wrap_test_tracker.sv
rtl/pcs_wrap_test_bus.sv
rtl/pcs_wrap_test_status.sv
rtl/pcs_wrap_test.sv
rtl/pcs_mem_wrapper.sv
rtl/sva/pcs_march_checker.sv
rtl/sva/pcs_tte_checker.sv
rtl/sva/pcs_wrap_test_checker.sv
rtl/sva/pcs_mem_wrapper_checker.sv
dv/unit/wrap_test/tb_wrap_stages.sv
dv/campaign/wrap/tb_wrap_campaign.sv
dv/model/pcs_secded.c
dv/model/pcs_model.c
dv/model/pcs_march_model.c
dv/model/pcs_boot_model.c
dv/model/pcs_hdr.c
dv/model/pcs_wrap_model.c
