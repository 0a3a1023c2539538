BUILD ?= build
HOST_BUILD := $(BUILD)/host
HOST_SEEDS ?= 1 2 3
HOST_BURSTS ?= 3000

HOST_RTL := \
	rtl/mz_pkg.sv \
	rtl/host/mz_host_fifo.sv \
	rtl/host/mz_host_beat.sv \
	rtl/host/mz_host_decode.sv \
	rtl/host/mz_host_ring.sv \
	rtl/host/mz_host_axi_wr.sv \
	rtl/host/mz_host_axi_rd.sv \
	rtl/host/mz_host_regs.sv \
	rtl/host/mz_host_seq.sv \
	rtl/host/mz_host.sv

HOST_TB := \
	dv/unit/host/mz_host_model.sv \
	dv/unit/host/tb_mz_host.sv

.PHONY: test-host lint-host synth-host

test-host: $(HOST_BUILD)/Vtb_mz_host
	@status=0; \
	for seed in $(HOST_SEEDS); do \
		log=$(HOST_BUILD)/seed$$seed.log; \
		$(HOST_BUILD)/Vtb_mz_host +seed=$$seed +bursts=$(HOST_BURSTS) > $$log 2>&1 || status=1; \
		grep "^tb_mz_host\|ERROR\|%Error\|%Fatal" $$log | head -20; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-host: FAILED, logs in $(HOST_BUILD)"; exit 1; fi; \
	echo "test-host: passed on seeds $(HOST_SEEDS)"

$(HOST_BUILD)/Vtb_mz_host: $(HOST_RTL) $(HOST_TB)
	@mkdir -p $(HOST_BUILD)
	verilator --binary --timing --assert --build-jobs 8 -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_mz_host -Mdir $(HOST_BUILD)/obj -o ../Vtb_mz_host \
		$(HOST_RTL) $(HOST_TB)

lint-host:
	verilator --lint-only -Wall --top-module mz_host rtl/lint.vlt $(HOST_RTL)
	slang -q --top mz_host $(HOST_RTL)
	@echo "lint-host: verilator and slang clean"

synth-host:
	@mkdir -p $(HOST_BUILD)/synth
	yosys -q -l $(HOST_BUILD)/synth/mz_host.log -p "read_slang -DSYNTHESIS $(HOST_RTL) \
		--top mz_host; synth -flatten -top mz_host; \
		select -assert-none t:\$$dlatch* t:\$$_DLATCH*; \
		tee -o $(HOST_BUILD)/synth/mz_host.stat stat"
	@echo "synth-host: mz_host has no latch"
