`verilator_config
// The package holds constants for every unit, and one unit reads only a few.
lint_off -rule UNUSEDPARAM -file "*/rtl/mz_pkg.sv"
