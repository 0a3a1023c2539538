`verilator_config

/* mz_pkg holds constants for every unit, and a build reads only some of them. */
lint_off -rule UNUSEDPARAM -file "*mz_pkg.sv"

/* Reset nets are sampled by the disable iff clauses of assertions, which
   Verilator counts as a synchronous use. No flop takes them as data. */
lint_off -rule SYNCASYNCNET -file "*mz_reset_sync.sv"
