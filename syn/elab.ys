read_slang -f rtl/mz_dsp.f --top mz_dsp -D SYNTHESIS
hierarchy -check -top mz_dsp
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
check -assert -initdrv
