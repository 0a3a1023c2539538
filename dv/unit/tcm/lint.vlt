`verilator_config
// The unit lint sees only a few users of the shared package.
lint_off -rule UNUSEDPARAM -file "*rtl/mz_pkg.sv"
