# RESET PINS
# The flow leaves recovery and removal checks off, so they are switched on for
# this report to time the asynchronous reset pins against the built clock tree.
set sta_recovery_removal_checks_enabled 1

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -$min_max -corner $corner]
    set total [sta::total_negative_slack -$min_max -corner $corner]
    puts $report [format "timing %s %s worst %.1f tns %.1f" $corner $check $worst $total]
  }
  foreach {check min_max} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $min_max \
      -scenes $corner -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $report [format "timing %s %s none" $corner $check]
    } else {
      set worst [sta::time_sta_ui [[lindex $paths 0] slack]]
      puts $report [format "timing %s %s worst %.1f" $corner $check $worst]
    }
  }
}

# ROUTING
set block [ord::get_db_block]
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $report "nets $nets routed $routed"

# CELLS AND AREA
set cells 0
set macros 0
set physical 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    incr physical
    continue
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $report [format "cells %d macros %d physical %d area %.1f core %.1f utilization %.1f" \
  $cells $macros $physical $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]
close $report
