set top $::env(DESIGN_NAME)

# CUT INSTANCES
# Each instance in MZ_CUT_INSTANCES is removed, and its pins become ports of
# the top, which constraint.sdc then budgets like any other port.
foreach instance $::env(MZ_CUT_INSTANCES) {
  select -assert-count 1 $top/c:$instance
  expose -evert -sep _ $top/c:$instance

  # Drop the clock and reset pins, because as output ports they would end the
  # clock tree and the reset buffers at the die edge.
  foreach pin {clk_i rst_ni} {
    select -assert-count 1 $top/o:${instance}_$pin
    delete -port $top/w:${instance}_$pin
  }
}

# Remove the modules that are no longer instantiated
hierarchy -top $top
