# OpenSTA timing of the synthesized netlist at one corner, ideal clocks and no wires: sta synth_sta.tcl
# with SYNTH_OUT, SYNTH_TOP, SYNTH_SDC, STA_LIBS, STA_CORNER and STA_DELAY (max for setup, min for hold)
set out $env(SYNTH_OUT)
set corner $env(STA_CORNER)
set delay $env(STA_DELAY)

foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $env(SYNTH_TOP)
read_sdc $env(SYNTH_SDC)

report_checks -path_delay $delay -group_path_count 10 -fields {fanout} -digits 1 > $out/sta_${delay}_${corner}.txt

set report [open $out/sta_${delay}_${corner}.slack w]
puts $report [format %.1f [worst_slack -$delay]]
close $report
