# Figures for the release checks, read after extraction in the final report.
# Slacks are in the library time unit (ps).

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# ROUTING
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"
puts $signoff "design_routed [design_is_routed]"

# CLOCK AND CLEAR TREES
source [file join [file dirname [info script]] control_tree.tcl]
puts $signoff "control_tree_faults [check_control_tree clk rst_n]"

# AREA
set cells 0
set std_area 0.0
set macro_area 0.0
set dbu [$block getDefUnits]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
  } else {
    set std_area [expr {$std_area + $area}]
  }
  incr cells
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
puts $signoff "cells $cells"
puts $signoff [format "std_cell_area_um2 %.1f" $std_area]
puts $signoff [format "macro_area_um2 %.1f" $macro_area]
puts $signoff [format "core_area_um2 %.1f" $core_area]
puts $signoff [format "die_um %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $signoff [format "utilization_pct %.1f" [expr {100.0 * ($std_area + $macro_area) / $core_area}]]

# TIMING
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup_ws %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $signoff [format "setup_tns %s %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $signoff [format "hold_ws %s %.1f" $corner [worst_slack -min -corner $corner]]
  puts $signoff [format "hold_tns %s %.1f" $corner [total_negative_slack -min -corner $corner]]
}
close $signoff

# WORST PATHS
set paths_file [file join $::env(REPORTS_DIR) 6_signoff_paths.rpt]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -fields {slew capacitance fanout} -digits 1 >> $paths_file
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -fields {slew capacitance fanout} -digits 1 >> $paths_file
}
