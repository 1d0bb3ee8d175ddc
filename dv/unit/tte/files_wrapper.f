rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_enc.sv
rtl/common/pcs_ram_1r1w.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/if/pcs_ref_if.sv
rtl/if/pcs_seg_if.sv
rtl/if/pcs_cfg_if.sv
rtl/if/pcs_err_if.sv
rtl/pcs_tte.sv
rtl/sva/pcs_tte_checker.sv
dv/unit/tte/tb_tte_wrapper.sv
