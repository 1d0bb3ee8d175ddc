[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top pcs_accum_map_formal pcs_pkg.sv pcs_accum_map.sv pcs_accum_map_formal.sv
prep -top pcs_accum_map_formal

[files]
../rtl/pcs_pkg.sv
../rtl/pcs_accum_map.sv
pcs_accum_map_formal.sv
