[options]
mode prove
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top pcs_accum_formal pcs_pkg.sv pcs_secded_pkg.sv pcs_secded_enc.sv pcs_secded_syndrome.sv pcs_secded_correct.sv pcs_bank_if.sv pcs_slot_if.sv pcs_err_if.sv pcs_stat_if.sv pcs_accum_map.sv pcs_accum.sv pcs_accum_formal.sv
prep -top pcs_accum_formal

[files]
../rtl/pcs_pkg.sv
../rtl/common/pcs_secded_pkg.sv
../rtl/common/pcs_secded_enc.sv
../rtl/common/pcs_secded_syndrome.sv
../rtl/common/pcs_secded_correct.sv
../rtl/if/pcs_bank_if.sv
../rtl/if/pcs_slot_if.sv
../rtl/if/pcs_err_if.sv
../rtl/if/pcs_stat_if.sv
../rtl/pcs_accum_map.sv
../rtl/pcs_accum.sv
pcs_accum_formal.sv
