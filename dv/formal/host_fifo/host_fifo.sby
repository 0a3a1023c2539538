[tasks]
depth2
depth8

[options]
mode prove



[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G Depth=2 --top mz_host_fifo_formal mz_host_fifo.sv mz_host_fifo_formal.sv
depth8: read_slang -D FORMAL -G Depth=8 --top mz_host_fifo_formal mz_host_fifo.sv mz_host_fifo_formal.sv
prep -top mz_host_fifo_formal

[files]
../../../rtl/host/mz_host_fifo.sv
mz_host_fifo_formal.sv
