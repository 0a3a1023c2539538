[tasks]
mshrs4
stores
progress

[options]
mshrs4: mode prove
stores: mode bmc
stores: depth 64
progress: mode prove

[engines]
mshrs4: abc pdr
stores: smtbmc --keep-going yices
progress: abc pdr

[script]
mshrs4: read_slang -D FORMAL -G CacheBytes=256 -G LineBits=3 -G ByteBits=1 -G FixedWatch=1 -G HeldStores=0 --top mz_dcache_mshr_formal mz_pkg.sv mz_dcache_mshr.sv mz_dcache_mshr_formal.sv
stores: read_slang -D FORMAL -G CacheBytes=256 -G LineBits=3 -G ByteBits=1 -G StoresOnly=1 -G HeldStores=0 --top mz_dcache_mshr_formal mz_pkg.sv mz_dcache_mshr.sv mz_dcache_mshr_formal.sv
progress: read_slang -D FORMAL -G CacheBytes=256 -G LineBits=3 -G ByteBits=1 -G FixedWatch=1 -G HeldStores=0 -G LoadsEveryCycle=1 --top mz_dcache_mshr_formal mz_pkg.sv mz_dcache_mshr.sv mz_dcache_mshr_formal.sv
prep -top mz_dcache_mshr_formal
mshrs4: chformal -assert -remove mz_dcache_mshr_formal/free_bound mz_dcache_mshr_formal/install_turn mz_dcache_mshr_formal/store_progress mz_dcache_mshr_formal/store_ahead
stores: chformal -assert -remove mz_dcache_mshr_formal/one_owner mz_dcache_mshr_formal/ar_one_per_id mz_dcache_mshr_formal/beat_in_buffer mz_dcache_mshr_formal/beat_forwarded mz_dcache_mshr_formal/store_progress mz_dcache_mshr_formal/store_ahead
progress: chformal -assert -remove mz_dcache_mshr_formal/one_owner mz_dcache_mshr_formal/ar_one_per_id mz_dcache_mshr_formal/beat_in_buffer mz_dcache_mshr_formal/beat_forwarded mz_dcache_mshr_formal/free_bound mz_dcache_mshr_formal/install_turn

[files]
../../../rtl/mz_pkg.sv
../../../rtl/cache/mz_dcache_mshr.sv
mz_dcache_mshr_formal.sv
