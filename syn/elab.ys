read_slang -f rtl/mz_dsp.f --top mz_dsp -D SYNTHESIS
hierarchy -check -top mz_dsp
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
check -assert -initdrv

# RESET NETS
# A net on the reset pin of a flop is a reset net. It may reach only reset
# pins, the flops of a reset synchronizer, and a gate whose output is itself a
# reset net. opt_dff turns the async-load flops of the reader into $adff, and
# opt_clean merges the names that flatten leaves on one net.
opt_expr
opt_dff
opt_clean
select -set reset_nets t:$adff t:$adffe %u %ci1:+[ARST] w:* %i
select -set reset_readers @reset_nets %co1:-[ARST] t:* %i
select -set reset_gates @reset_nets %ci1:+[Y] t:* %i
select -set synchronizers t:$adff a:src=*mz_reset_sync.sv* %i
select -assert-min 2 @synchronizers
select -assert-none @reset_readers @reset_gates %d @synchronizers %d

# The internal debug reset drives every register of mz_debug, and its flop
# count goes to the log for the layout
select -set debug_reset w:u_debug.internal_reset_nq %co1:+[ARST] t:$adff %i
stat -width @debug_reset
