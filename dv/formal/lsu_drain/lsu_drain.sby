[tasks]
entries8

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G Entries=8 --top mz_lsu_drain_formal mz_pkg.sv mz_lsu_pkg.sv mz_store_buffer.sv mz_lsu_port.sv mz_lsu_drain_formal.sv
prep -top mz_lsu_drain_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/core/mz_lsu_pkg.sv
../../../rtl/core/mz_store_buffer.sv
../../../rtl/core/mz_lsu_port.sv
mz_lsu_drain_formal.sv
