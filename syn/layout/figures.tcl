# figures of the routed design for the report reader, one name and value a line
# The final report step runs this after its extraction. Where the extraction did not run, the step times
# the design on estimated parasitics instead, and the file says so, which the reader refuses.
set results $::env(RESULTS_DIR)
set spef $results/6_final.spef
if {[file exists $spef] && [file mtime $spef] >= [file mtime $results/6_final.def]} {
  set parasitics extracted
} else {
  set parasitics estimated
}

# drivers of a net with a load that the extracted parasitics leave without a wire; a driver whose net has
# no load (an unused macro output or carry) has no wire to extract
with_output_to_variable annotation { report_parasitic_annotation -report_unannotated }
if {[regexp {Found ([0-9]+) unannotated drivers} $annotation]} {
  set unannotated 0
  foreach line [split $annotation "\n"] {
    set name [string trim $line]
    if {$name eq "" || [string match "Found *" $name]} {
      continue
    }
    set pins [get_pins -quiet $name]
    if {[llength $pins] == 1} {
      set net [get_nets -quiet -of_objects $pins]
      if {$net ne "" && [llength [get_pins -quiet -of_objects $net]]
          + [llength [get_ports -quiet -of_objects $net]] < 2} {
        continue
      }
    }
    incr unannotated
  }
} else {
  set unannotated unknown
}

set figures_file $::env(REPORTS_DIR)/6_figures.txt
set figures [open $figures_file w]
puts $figures "parasitics $parasitics"
puts $figures "unannotated_drivers $unannotated"

# worst slack at each corner, in picoseconds
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack_$corner [format %.1f [worst_slack -corner $corner -max]]"
  puts $figures "hold_slack_$corner [format %.1f [worst_slack -corner $corner -min]]"
}
# area of the logic and of the macros, and the share of the core that they fill; fillers and taps count as neither
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
set macro_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macros
  } else {
    set cell_area [expr {$cell_area + $area}]
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures "cell_area_um2 [format %.1f $cell_area]"
puts $figures "macro_area_um2 [format %.1f $macro_area]"
puts $figures "core_area_um2 [format %.1f $core_area]"
puts $figures "utilization_percent [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"

# markers that the detailed router left; those of the global route mark congestion only
set markers 0
foreach category [$block getMarkerCategories] {
  if {![string match "Global route*" [$category getName]]} {
    incr markers [$category getMarkerCount]
  }
}
puts $figures "router_markers $markers"

close $figures
puts "wrote $figures_file"
