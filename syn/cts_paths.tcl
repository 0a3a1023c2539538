source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_place.odb 3_place.sdc
set_dont_use $::env(DONT_USE_CELLS)

# CLOCK TREE
repair_clock_inverters
clock_tree_synthesis -sink_clustering_enable -repair_clock_nets
set_propagated_clock [all_clocks]
estimate_parasitics -placement

# LATENCY
report_clock_skew -setup
report_clock_skew -hold
report_clock_latency

# WORST PATHS
report_checks -path_delay max -corner WC -path_group clk -format full_clock_expanded
report_checks -path_delay max -corner WC -path_group clk -group_path_count 12 -format end
report_checks -path_delay min -corner BC -path_group clk -format full_clock_expanded
report_checks -path_delay min -corner BC -path_group clk -group_path_count 12 -format end
report_checks -path_delay max -corner WC -path_group clk -from [all_registers] -to [all_registers]

# TOTALS
foreach corner {WC BC} {
  foreach min_max {max min} {
    puts [format "%s %s worst %.1f tns %.1f" $corner $min_max \
      [sta::worst_slack -$min_max -corner $corner] \
      [sta::total_negative_slack -$min_max -corner $corner]]
  }
}
