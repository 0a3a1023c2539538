[tasks]
sets2

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_slang -D FORMAL -G CacheBytes=256 -G LineBits=3 -G ByteBits=1 -G FreeBound=48 --top mz_dcache_mshr_formal mz_pkg.sv mz_dcache_mshr.sv mz_dcache_mshr_formal.sv
prep -top mz_dcache_mshr_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/cache/mz_dcache_mshr.sv
mz_dcache_mshr_formal.sv
