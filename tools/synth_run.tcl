# one synthesis run, with the SYNTH_ variables that tools/synth.sh sets
set out $env(SYNTH_OUT)
set_thread_count $env(SYNTH_THREADS)

foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
foreach lef $env(SYNTH_LEFS) {
  read_lef $lef
}

# a combinational loop is an error; registers keep the polarity of the source for equivalence checks
set_design_rules -no_loops -same_polarity

set read_options [list -top $env(SYNTH_TOP)]
foreach param $env(SYNTH_PARAMS) {
  lappend read_options -parameter $param
}
foreach box $env(SYNTH_BLACKBOX) {
  lappend read_options -blackbox $box
}
read_rtl {*}$read_options $env(SYNTH_FILES)
read_sdc $env(SYNTH_SDC)

# paths between registers get 5% on top as room for what layout loses; no margin goes to layout.
# gatesyn aims at 95% of the period, because report_results times with ideal clocks and leaves
# the fan-out that the estimate counts as buffered unbuffered, and the full size must meet the
# clock there too
set_layout_estimate -figures {derate 0.05 aim 0.95}

synthesize -removed $out/removed.txt

write_netlist $out/netlist.v
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -format full > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
report_self_check > $out/self_check.txt
