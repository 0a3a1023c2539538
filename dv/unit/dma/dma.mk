BUILD ?= build

DMA_BUILD := $(BUILD)/dma
DMA_SEEDS ?= 1 2 3
DMA_ROUNDS ?= 40
DMA_RTL := rtl/mz_pkg.sv rtl/dma/mz_dma_chan.sv rtl/dma/mz_dma_buf.sv rtl/dma/mz_dma.sv

# The reduced build has the channel count of MzDmaLayoutCfg. Set
# DMA_REDUCED_SLOTS=2 to test the half-size burst buffer as well.
DMA_REDUCED_CHANNELS ?= 2
DMA_REDUCED_SLOTS ?= 4
DMA_REDUCED_ROUNDS ?= 80
DMA_REDUCED_BUILD := $(DMA_BUILD)/reduced_$(DMA_REDUCED_CHANNELS)ch_$(DMA_REDUCED_SLOTS)slots

.PHONY: test-dma test-dma-reduced test-dma-checks lint-dma

test-dma: $(DMA_BUILD)/Vtb_dma
	@status=0; \
	for seed in $(DMA_SEEDS); do \
	  log=$(DMA_BUILD)/seed$$seed.log; \
	  $(DMA_BUILD)/Vtb_dma +seed=$$seed +rounds=$(DMA_ROUNDS) +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1 || status=1; \
	  grep "^tb_dma\|ERROR\|%Error\|%Fatal" $$log | head -20; \
	  grep -q "^tb_dma: PASSED" $$log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-dma: FAILED, logs in $(DMA_BUILD)"; exit 1; fi; \
	echo "test-dma: passed on seeds $(DMA_SEEDS)"

$(DMA_BUILD)/Vtb_dma: $(DMA_RTL) dv/unit/dma/tb_dma.sv
	mkdir -p $(DMA_BUILD)
	verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "-s" \
	  --Mdir $(DMA_BUILD)/obj -o ../Vtb_dma --top-module tb_dma \
	  $(DMA_RTL) dv/unit/dma/tb_dma.sv > $(DMA_BUILD)/build.log 2>&1 || (tail -30 $(DMA_BUILD)/build.log; exit 1)

# The reduced build has the same seeds and more rounds, because each round
# runs fewer channels.
test-dma-reduced: $(DMA_REDUCED_BUILD)/Vtb_dma
	@status=0; \
	for seed in $(DMA_SEEDS); do \
	  log=$(DMA_REDUCED_BUILD)/seed$$seed.log; \
	  $(DMA_REDUCED_BUILD)/Vtb_dma +seed=$$seed +rounds=$(DMA_REDUCED_ROUNDS) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 || status=1; \
	  grep "^tb_dma\|ERROR\|%Error\|%Fatal" $$log | head -20; \
	  grep -q "^tb_dma: PASSED" $$log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-dma-reduced: FAILED, logs in $(DMA_REDUCED_BUILD)"; exit 1; fi; \
	echo "test-dma-reduced: passed on seeds $(DMA_SEEDS) with $(DMA_REDUCED_CHANNELS) channels and $(DMA_REDUCED_SLOTS) slots"

$(DMA_REDUCED_BUILD)/Vtb_dma: $(DMA_RTL) dv/unit/dma/tb_dma.sv
	mkdir -p $(DMA_REDUCED_BUILD)
	verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "-s" \
	  --Mdir $(DMA_REDUCED_BUILD)/obj -o ../Vtb_dma --top-module tb_dma \
	  -GChannels=$(DMA_REDUCED_CHANNELS) -GBufSlots=$(DMA_REDUCED_SLOTS) $(DMA_RTL) dv/unit/dma/tb_dma.sv \
	  > $(DMA_REDUCED_BUILD)/build.log 2>&1 || (tail -30 $(DMA_REDUCED_BUILD)/build.log; exit 1)

# The directed checks (bad descriptors found before any burst, and a core
# START that meets an abort of the command port) run in both builds with
# +directed=1, ahead of the random rounds.
test-dma-checks: $(DMA_BUILD)/Vtb_dma $(DMA_REDUCED_BUILD)/Vtb_dma
	@status=0; \
	for run in $(DMA_BUILD):$(DMA_ROUNDS) $(DMA_REDUCED_BUILD):$(DMA_REDUCED_ROUNDS); do \
	  build=$${run%:*}; \
	  for seed in $(DMA_SEEDS); do \
	    log=$$build/checks_seed$$seed.log; \
	    $$build/Vtb_dma +seed=$$seed +rounds=$${run##*:} +directed=1 +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1 || status=1; \
	    grep "^tb_dma: FAILED\|ERROR\|%Error\|%Fatal" $$log | head -20; \
	    grep -q "^tb_dma: PASSED" $$log || status=1; \
	  done; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-dma-checks: FAILED, logs checks_seed*.log in $(DMA_BUILD) and $(DMA_REDUCED_BUILD)"; exit 1; fi; \
	echo "test-dma-checks: passed on seeds $(DMA_SEEDS) with 8 and $(DMA_REDUCED_CHANNELS) channels"

lint-dma:
	verilator --lint-only -Wall rtl/lint.vlt $(DMA_RTL) --top-module mz_dma
	slang -q $(DMA_RTL) --top mz_dma
	slang -q $(DMA_RTL) --top mz_dma -G Cfg=mz_pkg::MzDmaLayoutCfg
	@echo "lint-dma: verilator and slang clean"

# GATE LEVEL
# The routed netlist of make pnr UNIT=mz_dma PNR_SIZE=reduced has 2 channels
# and 2 buffer slots, so it cannot replace the 8-channel mz_dma of the lockstep
# top. It runs in tb_dma at its own size instead, with the cell models that
# dv/gls/run_gls.py gives a Verilator run. The netlist keeps the ports of the
# RTL but none of its parameters.
DMA_GLS_NETLIST ?= $(BUILD)/pnr/results/asap7/mz_dma/base/6_final.v
DMA_GLS_BUILD := $(DMA_BUILD)/gls

.PHONY: gls-dma-reduced

gls-dma-reduced:
	@test -f $(DMA_GLS_NETLIST) || { echo "gls-dma-reduced: no netlist $(DMA_GLS_NETLIST)"; exit 1; }
	mkdir -p $(DMA_GLS_BUILD)
	$(PYTHON) dv/gls/run_gls.py --cell-models > $(DMA_GLS_BUILD)/cells.f || { cat $(DMA_GLS_BUILD)/cells.f; exit 1; }
	verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -MAKEFLAGS "-s" \
	  --Mdir $(DMA_GLS_BUILD)/obj -o ../Vtb_dma --top-module tb_dma \
	  -GChannels=2 -GBufSlots=2 rtl/mz_pkg.sv $(DMA_GLS_NETLIST) -f $(DMA_GLS_BUILD)/cells.f dv/unit/dma/tb_dma.sv \
	  > $(DMA_GLS_BUILD)/build.log 2>&1 || (tail -30 $(DMA_GLS_BUILD)/build.log; exit 1)
	@status=0; \
	for directed in 0 1; do \
	  for seed in $(DMA_SEEDS); do \
	    log=$(DMA_GLS_BUILD)/seed$$seed.directed$$directed.log; \
	    $(DMA_GLS_BUILD)/Vtb_dma +seed=$$seed +rounds=$(DMA_REDUCED_ROUNDS) +directed=$$directed \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 || status=1; \
	    grep "^tb_dma: FAILED\|^tb_dma: PASSED\|ERROR\|%Error\|%Fatal" $$log | head -20; \
	    grep -q "^tb_dma: PASSED" $$log || status=1; \
	  done; \
	done; \
	if [ $$status -ne 0 ]; then echo "gls-dma-reduced: FAILED, logs in $(DMA_GLS_BUILD)"; exit 1; fi; \
	echo "gls-dma-reduced: the routed netlist passed tb_dma on seeds $(DMA_SEEDS) with 2 channels and 2 slots, without and with the directed checks"
