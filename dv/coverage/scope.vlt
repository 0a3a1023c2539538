`verilator_config

// Coverage counts the design only, so the testbench files are left out
coverage_off -file "*/dv/tb/*"
