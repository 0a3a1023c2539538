`verilator_config
// mz_pkg holds constants for every unit, and a build reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/mz_pkg.sv"
