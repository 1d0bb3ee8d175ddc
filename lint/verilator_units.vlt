`verilator_config

// a unit linted as its own top has no peer on the far side of its interfaces;
// the whole-design lint sees both sides and keeps these checks
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// the register package's constants serve the register block alone; a unit top that reads
// the whole design list elaborates the package without using them
lint_off -rule UNUSEDPARAM -file "*rtl/pcs_regs_pkg.sv"
