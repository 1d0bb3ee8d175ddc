[options]
mode prove
depth 80

[engines]
abc pdr

[script]
read_slang --top pcs_ref_arbiter_formal pcs_pkg.sv pcs_ref_arbiter.sv pcs_ref_arbiter_formal.sv
prep -top pcs_ref_arbiter_formal

[files]
../rtl/pcs_pkg.sv
../rtl/pcs_ref_arbiter.sv
pcs_ref_arbiter_formal.sv
