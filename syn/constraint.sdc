set clk_name      clk
set clk_port_name clk_i
set clk_period    2777
set io_max_pct    0.30
set io_min_delay  50
set io_min_output -50

# CLOCK
# A combinational leaf unit has no clock port. It is timed against a virtual
# clock with no port delay, so its slack is the period minus its own delay.
set clk_port [get_ports -quiet $clk_port_name]
if { [llength $clk_port] > 0 } {
  create_clock -name $clk_name -period $clk_period $clk_port
  set data_inputs [all_inputs -no_clocks]
  set io_max_delay [expr {$clk_period * $io_max_pct}]
} else {
  create_clock -name $clk_name -period $clk_period
  set data_inputs [all_inputs]
  set io_max_delay 0
  set io_min_delay 0
  set io_min_output 0
}

# PORT DELAYS
set_input_delay  -max $io_max_delay -clock $clk_name $data_inputs
set_input_delay  -min $io_min_delay -clock $clk_name $data_inputs
set_output_delay -max $io_max_delay -clock $clk_name [all_outputs]
set_output_delay -min $io_min_output -clock $clk_name [all_outputs]
