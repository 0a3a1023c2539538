[tasks]
queue2

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G WQueueDepth=2 -G NumTracked=2 -G DataBits=2 --top mz_axi_arb_formal mz_pkg.sv mz_axi_arb.sv mz_axi_arb_formal.sv
prep -top mz_axi_arb_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/cache/mz_axi_arb.sv
mz_axi_arb_formal.sv
