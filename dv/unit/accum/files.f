rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/if/pcs_slot_if.sv
rtl/if/pcs_bank_if.sv
rtl/if/pcs_err_if.sv
rtl/if/pcs_stat_if.sv
rtl/common/pcs_secded_enc.sv
rtl/common/pcs_secded_syndrome.sv
rtl/common/pcs_secded_correct.sv
rtl/pcs_accum_map.sv
rtl/pcs_accum.sv
rtl/sva/pcs_accum_checker.sv
rtl/sva/pcs_accum_map_checker.sv
dv/unit/accum/tb_accum.sv
