[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pcs_wrap_test_formal pcs_pkg.sv pcs_wrap_test_tracker.sv pcs_wrap_test_bus.sv pcs_wrap_test_formal.sv
prep -top pcs_wrap_test_formal

[files]
../rtl/pcs_pkg.sv
../rtl/pcs_wrap_test_tracker.sv
../rtl/pcs_wrap_test_bus.sv
pcs_wrap_test_formal.sv
