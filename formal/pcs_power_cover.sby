[options]
mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top pcs_power_formal pcs_pkg.sv pcs_cfg_if.sv pcs_power_if.sv pcs_err_if.sv pcs_sync.sv pcs_power.sv pcs_power_formal.sv
prep -top pcs_power_formal

[files]
../rtl/pcs_pkg.sv
../rtl/if/pcs_cfg_if.sv
../rtl/if/pcs_power_if.sv
../rtl/if/pcs_err_if.sv
../rtl/common/pcs_sync.sv
../rtl/pcs_power.sv
pcs_power_formal.sv
