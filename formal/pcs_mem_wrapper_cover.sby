[options]
mode cover
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top pcs_mem_wrapper_formal pcs_pkg.sv pcs_ram_1r1w.sv pcs_mem_wrapper.sv pcs_mem_wrapper_formal.sv
prep -top pcs_mem_wrapper_formal

[files]
../rtl/pcs_pkg.sv
../rtl/common/pcs_ram_1r1w.sv
../rtl/pcs_mem_wrapper.sv
pcs_mem_wrapper_formal.sv
