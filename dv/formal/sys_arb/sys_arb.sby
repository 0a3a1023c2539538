[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G RspDepth=2 --top mz_sys_arb_formal mz_pkg.sv mz_sys_arb.sv mz_sys_arb_formal.sv
depth4: read_slang -D FORMAL -G RspDepth=4 --top mz_sys_arb_formal mz_pkg.sv mz_sys_arb.sv mz_sys_arb_formal.sv
prep -top mz_sys_arb_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/mem/mz_sys_arb.sv
mz_sys_arb_formal.sv
