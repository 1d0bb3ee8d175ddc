# the store's transparent engine with its segment verdict ports open, as the top level leaves them;
# nets that drive nothing are purged, because eqy would compare them by name
[gold]
read_slang --top pcs_tte_store_equiv -y gold/rtl -y gold/rtl/common -y gold/rtl/if --libext .sv gold/rtl/pcs_pkg.sv gold/rtl/common/pcs_secded_pkg.sv gold/formal/mutants/pcs_tte_store_equiv.sv
prep -top pcs_tte_store_equiv
opt_clean -purge
memory_map
setundef -zero

[gate]
read_slang --top pcs_tte_store_equiv -y gate/rtl -y gate/rtl/common -y gate/rtl/if --libext .sv gate/rtl/pcs_pkg.sv gate/rtl/common/pcs_secded_pkg.sv gold/formal/mutants/pcs_tte_store_equiv.sv
prep -top pcs_tte_store_equiv
opt_clean -purge
memory_map
setundef -zero

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 4
