[tasks]
entries8

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G Entries=8 -G NumLookups=1 -G ByteBits=1 --top mz_store_buffer_formal mz_pkg.sv mz_store_buffer.sv mz_store_buffer_formal.sv
prep -top mz_store_buffer_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/core/mz_store_buffer.sv
mz_store_buffer_formal.sv
