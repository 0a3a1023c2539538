set top      $::env(MZ_TOP)
set netlist  $::env(MZ_NETLIST)
set sdc      $::env(MZ_SDC)
set paths    [expr {[info exists ::env(MZ_PATHS)] ? $::env(MZ_PATHS) : 5}]

# LOAD
suppress_msg 1212
foreach lib $::env(MZ_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# Reset nets have no buffer tree before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# UNBUFFERED NETS
# A net with more loads than any buffered net (in practice the reset tree) has
# no buffer tree before placement. Its driver is given the delay and slew of a
# buffer tree, so the paths through it are timed as they will be once the
# layout flow has built one.
set fanout_limit 200
set tree_delay   200
set tree_slew    50
set clock_nets {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_nets [get_full_name $source]
  }
}
set unbuffered {}
foreach net [get_nets -hierarchical *] {
  if { [lsearch -exact $clock_nets [get_full_name $net]] >= 0 } {
    continue
  }
  # Pins on module boundaries of a hierarchical netlist have no timing arcs, so
  # only leaf pins are counted and given delays.
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    if { ![get_property $pin is_hierarchical] } {
      lappend loads $pin
    }
  }
  if { [llength $loads] <= $fanout_limit } {
    continue
  }
  lappend unbuffered [list [get_full_name $net] [llength $loads]]
  foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if { [get_property $driver is_hierarchical] } {
      continue
    }
    set arcs_from [get_pins -of_objects [$driver instance] -filter "direction == input"]
    set_assigned_delay -cell -from $arcs_from -to $driver $tree_delay
    set_assigned_transition $tree_slew $driver
  }
  set drivers {}
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if { ![get_property $pin is_hierarchical] } {
      lappend drivers $pin
    }
  }
  if { [llength $drivers] > 0 } {
    set_assigned_delay -net -from $drivers -to $loads 0
  }
  set_assigned_transition $tree_slew $loads
  set port [get_ports -quiet [get_full_name $net]]
  if { [llength $port] > 0 } {
    set_input_transition $tree_slew $port
  }
}

# PATH GROUPS
set registers [all_registers]
set inputs    [all_inputs -no_clocks]
set outputs   [all_outputs]
set groups    {}
if { [llength $registers] > 0 } {
  lappend groups reg2reg
  group_path -name reg2reg -from $registers -to [all_registers]
  if { [llength $inputs] > 0 } {
    lappend groups in2reg
    group_path -name in2reg -from $inputs -to [all_registers]
  }
  if { [llength $outputs] > 0 } {
    lappend groups reg2out
    group_path -name reg2out -from $registers -to $outputs
  }
}
if { [llength $inputs] > 0 && [llength $outputs] > 0 } {
  lappend groups in2out
  group_path -name in2out -from $inputs -to $outputs
}

proc ps { value } {
  return [format "%.1f" [expr {$value * 1e12}]]
}

# Pins run from the endpoint back to the clock source of a launching flop.
# The depth counts the cells between the launching and the capturing cell.
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}

proc start_pin { path } {
  global clock_sources
  set pins [$path pins]
  set start [lindex $pins end]
  if { [lsearch -exact $clock_sources [get_full_name $start]] >= 0 && [llength $pins] > 1 } {
    set start [lindex $pins end-1]
  }
  return $start
}

proc path_start { path } {
  return [get_full_name [start_pin $path]]
}

proc logic_depth { path } {
  set pins [$path pins]
  set ends [list [[lindex $pins 0] instance] [[start_pin $path] instance]]
  set cells {}
  foreach pin $pins {
    set inst [$pin instance]
    if { [get_full_name $inst] eq "" || [lsearch -exact $ends $inst] >= 0 } {
      continue
    }
    if { [lsearch -exact $cells $inst] < 0 } {
      lappend cells $inst
    }
  }
  return [llength $cells]
}

proc path_summary { end } {
  return [format "slack %8s ps  arrival %8s ps  depth %3d  %s -> %s" [ps [$end slack]] \
    [ps [$end data_arrival_time]] [logic_depth [$end path]] [path_start [$end path]] \
    [get_full_name [$end pin]]]
}

# DATA PATH SLACK
# Worst slack per endpoint over every group.
set data_groups {}
foreach group $groups {
  lappend data_groups $group
}
array set endpoint_slack {}
set setup_slack ""
foreach group $data_groups {
  set ends [find_timing_paths -path_delay max -path_group $group -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  foreach end $ends {
    set name [get_full_name [$end pin]]
    set slack [$end slack]
    if { ![info exists endpoint_slack($name)] || $slack < $endpoint_slack($name) } {
      set endpoint_slack($name) $slack
    }
  }
  set worst [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
  if { [llength $worst] > 0 } {
    set slack [[lindex $worst 0] slack]
    if { $setup_slack eq "" || $slack < $setup_slack } {
      set setup_slack $slack
    }
  }
}
set failing 0
set tns 0.0
foreach name [array names endpoint_slack] {
  if { $endpoint_slack($name) < 0 } {
    incr failing
    set tns [expr {$tns + $endpoint_slack($name)}]
  }
}
if { $setup_slack eq "" } {
  puts "Error: no constrained data path in $top"
  exit 1
}

# FLOPS PER UNIT
# The netlist is flat, so a register is placed in a unit by its name. Module
# instances are named u_*, and a generate scope (g_channel[0], say) stays in
# the unit name without counting as a level. Registers deeper than two
# instances count in the second, and those outside every instance in the top.
proc count_register { register kind } {
  global top unit_count
  set name [get_full_name $register]
  if { [regexp {^(_[0-9]+_|\$)} $name] } {
    error "register $name has a generated name that keeps no unit"
  }
  set units [list $top]
  set scope {}
  foreach part [lrange [split $name .] 0 end-1] {
    lappend scope $part
    if { [string match u_* $part] && [llength $units] < 3 } {
      lappend units [join $scope .]
    }
  }
  foreach unit $units {
    if { ![info exists unit_count($unit,flops)] } {
      foreach column {flops subtree latches macros} {
        set unit_count($unit,$column) 0
      }
    }
    if { $kind eq "flops" } {
      incr unit_count($unit,subtree)
    }
  }
  incr unit_count([lindex $units end],$kind)
}

# OpenSTA lists the SRAM macros as edge-triggered registers, so they get a
# column of their own and stay out of the flop count.
array set unit_count {}
foreach register [all_registers -edge_triggered -cells] {
  if { [string match fakeram* [get_property $register ref_name]] } {
    count_register $register macros
  } else {
    count_register $register flops
  }
}
foreach register [all_registers -level_sensitive -cells] {
  count_register $register latches
}

set register_count [llength [all_registers -cells]]
if { $register_count == 0 } {
  error "no register in $top"
}
set units [lmap key [array names unit_count *,flops] {string range $key 0 end-6}]
set units [linsert [lsort -dictionary [lsearch -all -inline -not -exact $units $top]] 0 $top]
set flops   0
set latches 0
set macros  0
foreach unit $units {
  incr flops   $unit_count($unit,flops)
  incr latches $unit_count($unit,latches)
  incr macros  $unit_count($unit,macros)
}
if { $flops + $latches + $macros != $register_count } {
  error "the units hold [expr {$flops + $latches + $macros}] flops, latches and macros,\
    but $top has $register_count registers"
}

# SUMMARY
set hold_slack   [sta::worst_slack_cmd min]
set failing_hold [sta::endpoint_violation_count min]

puts "SUMMARY $top"
puts "  worst setup slack (WC)    [ps $setup_slack] ps"
puts "  setup TNS (WC)            [ps $tns] ps"
puts "  failing setup endpoints   $failing"
puts "  worst hold slack (WC)     [ps $hold_slack] ps"
puts "  failing hold endpoints    $failing_hold"
puts "  flops                     $flops"
puts "  latches                   $latches"
puts "  macros                    $macros"
puts "  unbuffered nets           [llength $unbuffered] (over $fanout_limit loads, given $tree_delay ps and $tree_slew ps slew)"
foreach item $unbuffered {
  puts [format "    %-50s %6d loads" [lindex $item 0] [lindex $item 1]]
}

# FLOPS TABLE
puts "FLOPS $top"
set width [expr {max(4, [tcl::mathfunc::max {*}[lmap unit $units {string length $unit}]]) + 2}]
puts [format "  %-${width}s %8s %8s %8s %8s" unit flops subtree latches macros]
foreach unit $units {
  puts [format "  %-${width}s %8d %8d %8d %8d" $unit $unit_count($unit,flops) \
    $unit_count($unit,subtree) $unit_count($unit,latches) $unit_count($unit,macros)]
}
puts [format "  %-${width}s %8d %8s %8d %8d" total $flops "" $latches $macros]

# WORST PATH PER GROUP
puts "GROUPS $top"
foreach group {reg2reg in2reg reg2out in2out} {
  if { [lsearch -exact $groups $group] < 0 } {
    puts [format "  %-8s none" $group]
    continue
  }
  set ends [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
  if { [llength $ends] == 0 } {
    puts [format "  %-8s none" $group]
    continue
  }
  puts [format "  %-8s %s" $group [path_summary [lindex $ends 0]]]
}

# TOP ENDPOINTS
# Path ends live only until the next search, so each one is printed to a
# string at once. An endpoint reached from both an input and a register has a
# worst path in two groups, and only the worse one is kept.
puts "ENDPOINTS $top"
set ranked {}
foreach group $data_groups {
  foreach end [find_timing_paths -path_delay max -path_group $group \
                 -group_path_count 20 -endpoint_path_count 1] {
    lappend ranked [list [$end slack] [get_full_name [$end pin]] \
      [format "  slack %8s ps  depth %3d  %s -> %s" [ps [$end slack]] \
        [logic_depth [$end path]] [path_start [$end path]] [get_full_name [$end pin]]]]
  }
}
set listed {}
foreach item [lsort -real -index 0 $ranked] {
  if { [llength $listed] == 20 } {
    break
  }
  if { [lsearch -exact $listed [lindex $item 1]] < 0 } {
    lappend listed [lindex $item 1]
    puts [lindex $item 2]
  }
}

# PORT BUSES
# MZ_PORTS names port patterns (for example u_mshr_* of a cut unit). The worst
# path from each input bus and to each output bus gives the budgets at a cut.
# A pattern without wildcards, such as set_valid_i[4], gets a row of its own.
if { [info exists ::env(MZ_PORTS)] && $::env(MZ_PORTS) ne "" } {
  puts "PORTS $top"
  array set bus_bits {}
  foreach pattern $::env(MZ_PORTS) {
    set matched [get_ports -quiet $pattern]
    if { [llength $matched] == 0 } {
      puts "Error: no port matches $pattern"
      exit 1
    }
    foreach port $matched {
      set name [get_full_name $port]
      if { [lsearch -exact $clock_sources $name] >= 0 } {
        continue
      }
      if { [string match {*[*?]*} $pattern] } {
        set name [regsub {\[[0-9]+\]$} $name ""]
      }
      lappend bus_bits($name) $port
    }
  }
  foreach bus [lsort [array names bus_bits]] {
    set bits $bus_bits($bus)
    set direction [get_property [lindex $bits 0] direction]
    if { $direction eq "input" } {
      set ends [find_timing_paths -path_delay max -from $bits -group_path_count 1]
    } else {
      set ends [find_timing_paths -path_delay max -to $bits -group_path_count 1]
    }
    set worst ""
    foreach end $ends {
      if { $worst eq "" || [$end slack] < [lindex $worst 0] } {
        set worst [list [$end slack] [$end data_arrival_time] [path_start [$end path]] \
          [get_full_name [$end pin]]]
      }
    }
    if { $worst eq "" } {
      puts [format "  %-6s %-28s no timed path" $direction $bus]
      continue
    }
    lassign $worst slack arrival start finish
    puts [format "  %-6s %-28s slack %8s ps  arrival %8s ps  %s -> %s" $direction $bus \
      [ps $slack] [ps $arrival] $start $finish]
  }
}

# WORST PATHS
puts "PATHS $top"
foreach group $groups {
  report_checks -path_delay max -path_group $group -group_path_count $paths \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
}
report_checks -path_delay min -group_path_count 1 -digits 1

if { $latches > 0 } {
  puts "LATCHES $top"
  foreach latch [all_registers -level_sensitive -cells] {
    puts "  [get_full_name $latch]"
  }
}

# NAMED PATHS
# MZ_TO names cells by pattern (the store buffer of the LSU, say) and MZ_THROUGH
# names nets, and the worst setup path to those cells through those nets is
# reported. A pattern that matches nothing is an error.
if { [info exists ::env(MZ_TO)] || [info exists ::env(MZ_THROUGH)] } {
  set selection {}
  if { [info exists ::env(MZ_TO)] } {
    set cells [get_cells -quiet $::env(MZ_TO)]
    if { [llength $cells] == 0 } {
      puts "Error: no cell matches MZ_TO $::env(MZ_TO)"
      exit 1
    }
    lappend selection -to $cells
  }
  if { [info exists ::env(MZ_THROUGH)] } {
    set nets [get_nets -quiet $::env(MZ_THROUGH)]
    if { [llength $nets] == 0 } {
      puts "Error: no net matches MZ_THROUGH $::env(MZ_THROUGH)"
      exit 1
    }
    lappend selection -through $nets
  }
  puts "NAMED $top"
  set ends [find_timing_paths -path_delay max {*}$selection -group_path_count 1]
  if { [llength $ends] == 0 } {
    puts "Error: no constrained path for the named selection"
    exit 1
  }
  puts "  [path_summary [lindex $ends 0]]"
  report_checks -path_delay max {*}$selection -fields {fanout cap slew} -digits 1
}
