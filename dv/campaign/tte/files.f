rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_enc.sv
rtl/common/pcs_secded_syndrome.sv
rtl/common/pcs_secded_correct.sv
rtl/common/pcs_ram_1r1w.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/if/pcs_ref_if.sv
rtl/if/pcs_seg_if.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_inject_if.sv
rtl/pcs_ref_arbiter.sv
rtl/pcs_ref_segment.sv
rtl/pcs_ref_store.sv
rtl/pcs_tte.sv
rtl/sva/pcs_ref_store_checker.sv
rtl/sva/pcs_ref_segment_checker.sv
rtl/sva/pcs_tte_checker.sv
dv/model/pcs_secded.c
dv/campaign/tte/tte_campaign_dpi.c
dv/campaign/tte/tb_tte_campaign.sv
