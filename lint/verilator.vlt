`verilator_config

// the package serves every unit, and no single build uses all of it
lint_off -rule UNUSEDPARAM -file "*rtl/pcs_pkg.sv"

// the macro stub is named apart from its module so that it is never mistaken for a model of the macro
lint_off -rule DECLFILENAME -file "*syn/fakeregfile_64x64_stub.sv"

// the macro stub declares ports only, its behavior comes from the library view
lint_off -rule UNUSEDSIGNAL -file "*syn/fakeregfile_64x64_stub.sv"
lint_off -rule UNDRIVEN -file "*syn/fakeregfile_64x64_stub.sv"

// the window of a bin map is aligned by a package function that takes the whole map and reads
// only its window and fine width
lint_off -rule UNUSEDSIGNAL -file "*rtl/pcs_pkg.sv" -match "*'map'*"
