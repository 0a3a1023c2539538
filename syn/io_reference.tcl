# PORT BUDGETS ON THE BUILT TREE
# The port delays of the constraint file count from the clock at a flop of the
# neighbouring unit, which the top clocks from the same balanced tree. Once the
# tree of the unit is built, they are referred to the clock pin of the unit
# register with the median insertion delay, so that a port path sees the skew
# of the tree rather than its whole insertion delay.
# The flow clears SDC_FILE before this step, so the budgets are read from the
# constraint file beside this script.
set sdc_path [file join [file dirname [file normalize [info script]]] constraint.sdc]
set sdc_file [open $sdc_path]
set sdc_text [read $sdc_file]
close $sdc_file
foreach name {clk_period io_max_pct io_min_delay io_min_output} {
  if { ![regexp "\nset $name +(-?\[0-9.\]+)" $sdc_text -> value] } {
    error "io_reference: no value of $name in $sdc_path"
  }
  set budget($name) $value
}
set io_max_delay [expr {$budget(clk_period) * $budget(io_max_pct)}]
set io_min_delay $budget(io_min_delay)
set io_min_output $budget(io_min_output)

set sinks {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock == 1"] {
  lappend sinks [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if { [llength $sinks] == 0 } {
  error "io_reference: no register clock pin"
}
set sinks [lsort -real -index 0 $sinks]
set median [lindex $sinks [expr {[llength $sinks] / 2}]]
set reference [get_pins [lindex $median 1]]
puts [format "io_reference: port delays refer to %s (%.1f ps at WC, sinks %.1f to %.1f ps)" \
  [lindex $median 1] [lindex $median 0] [lindex [lindex $sinks 0] 0] [lindex [lindex $sinks end] 0]]

set clock [get_clocks clk]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $io_max_delay -clock $clock -reference_pin $reference $inputs
set_input_delay -min $io_min_delay -clock $clock -reference_pin $reference $inputs
set_output_delay -max $io_max_delay -clock $clock -reference_pin $reference $outputs
set_output_delay -min $io_min_output -clock $clock -reference_pin $reference $outputs

# REPAIR
# The flow's own repair after the tree is switched off (SKIP_CTS_REPAIR_TIMING),
# because it would fix hold against the ideal clock at the ports. It runs here
# on the referred budgets instead, followed by the flow's legalization.
repair_timing_helper
if { [catch { detailed_placement } message] } {
  error "io_reference: detailed placement failed after repair: $message"
}
check_placement -verbose
