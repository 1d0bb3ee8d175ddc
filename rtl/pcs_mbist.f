rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_enc.sv
rtl/common/pcs_secded_syndrome.sv
rtl/common/pcs_secded_correct.sv
rtl/common/pcs_ram_1r1w.sv
rtl/common/pcs_fifo.sv
rtl/common/pcs_sync.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_inject_if.sv
rtl/if/pcs_job_if.sv
rtl/if/pcs_log_if.sv
rtl/if/pcs_ref_if.sv
rtl/if/pcs_seg_if.sv
rtl/if/pcs_role_if.sv
rtl/if/pcs_slot_if.sv
rtl/if/pcs_stat_if.sv
rtl/if/pcs_test_if.sv
rtl/if/pcs_repair_if.sv
rtl/if/pcs_cam_if.sv
rtl/if/pcs_rowmap_if.sv
rtl/if/pcs_assign_if.sv
rtl/if/pcs_power_if.sv
rtl/if/pcs_wrap_if.sv
rtl/pcs_mem_wrapper.sv
rtl/pcs_wrap_test_tracker.sv
rtl/pcs_wrap_test_bus.sv
rtl/pcs_wrap_test_status.sv
rtl/pcs_wrap_test.sv
rtl/pcs_regs_pkg.sv
rtl/pcs_regs_commit.sv
rtl/pcs_regs_view.sv
rtl/pcs_regs.sv
rtl/pcs_accum_map.sv
rtl/pcs_accum.sv
rtl/pcs_power.sv
rtl/pcs_bank_map_search.sv
rtl/pcs_bank_map_jobs.sv
rtl/pcs_bank_map_report.sv
rtl/pcs_bank_map_tests.sv
rtl/pcs_bank_map_power.sv
rtl/pcs_bank_map_slots.sv
rtl/pcs_bank_map.sv
rtl/pcs_bank_router_cam.sv
rtl/pcs_bank_router_port.sv
rtl/pcs_bank_router.sv
rtl/pcs_readout_plan.sv
rtl/pcs_readout.sv
rtl/pcs_march.sv
rtl/pcs_repair.sv
rtl/pcs_boot_fuse.sv
rtl/pcs_boot_test.sv
rtl/pcs_boot_assign.sv
rtl/pcs_boot.sv
rtl/pcs_ref_arbiter.sv
rtl/pcs_ref_segment.sv
rtl/pcs_ref_store.sv
rtl/pcs_tte.sv
rtl/pcs_scrub.sv
rtl/pcs_err_log.sv
rtl/pcs_mbist.sv
