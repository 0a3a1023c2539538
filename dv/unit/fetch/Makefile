REPO ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit_fetch
SEEDS ?= 1 2 3 4 5 6 7 8
BUNDLES ?= 40000
# Entries of the branch target buffer: 8 builds the reduced layout's
# configuration, mz_layout_cfg(8,16384). Give each size its own BUILD.
BTB_ENTRIES ?= 64

RTL = $(REPO)/rtl/mz_pkg.sv \
      $(REPO)/rtl/core/mz_fetch_pkg.sv \
      $(REPO)/rtl/core/mz_btb.sv \
      $(REPO)/rtl/core/mz_return_stack.sv \
      $(REPO)/rtl/core/mz_loop_predecode.sv \
      $(REPO)/rtl/core/mz_loop_predict.sv \
      $(REPO)/rtl/core/mz_loop_buffer.sv \
      $(REPO)/rtl/core/mz_fetch_queue.sv \
      $(REPO)/rtl/core/mz_fetch_align.sv \
      $(REPO)/rtl/core/mz_fetch_f2.sv \
      $(REPO)/rtl/core/mz_loop_align.sv \
      $(REPO)/rtl/core/mz_fetch_al.sv \
      $(REPO)/rtl/mpu/mz_mpu_check.sv \
      $(REPO)/rtl/core/mz_fetch.sv
TB = $(CURDIR)/tb_fetch.sv
MODEL = $(CURDIR)/fetch_model.py
SIM = $(BUILD)/obj/tb_fetch

.PHONY: all lint test synth gls clean

all: lint test synth

lint:
	verilator --lint-only -Wall $(CURDIR)/lint.vlt --top-module mz_fetch $(RTL)
	slang --top mz_fetch $(RTL)

$(SIM): $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert --x-assign unique --x-initial unique -Wall -Wno-fatal $(CURDIR)/lint.vlt -j 4 \
	  --top-module tb_fetch -GBtbEntries=$(BTB_ENTRIES) -Mdir $(BUILD)/obj -o tb_fetch $(RTL) $(TB) > $(BUILD)/build.log 2>&1

test: $(SIM)
	set -e; for seed in $(SEEDS); do \
	  python3 $(MODEL) --mode random --seed $$seed --out $(BUILD)/random_$$seed; \
	  $(SIM) +dir=$(BUILD)/random_$$seed +seed=$$seed +bundles=$(BUNDLES) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed; \
	done
	set -e; for seed in 1 2 3; do \
	  python3 $(MODEL) --mode throughput --seed $$seed --out $(BUILD)/throughput_$$seed; \
	  $(SIM) +dir=$(BUILD)/throughput_$$seed +mode=throughput +seed=$$seed +bundles=100000; \
	done
	set -e; for seed in $(SEEDS); do \
	  python3 $(MODEL) --mode program --seed $$seed --bundles $(BUNDLES) --out $(BUILD)/program_$$seed; \
	  $(SIM) +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +bundles=$(BUNDLES) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed; \
	done
	set -e; for seed in 1 2; do \
	  $(SIM) +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +quiet \
	    +verilator+rand+reset+2 +verilator+seed+$$seed; \
	done
	set -e; for seed in $(SEEDS); do \
	  $(SIM) +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +bundles=$(BUNDLES) +stale_rate=0 \
	    +verilator+rand+reset+2 +verilator+seed+$$seed; \
	done
	set -e; for seed in 7 8; do \
	  $(SIM) +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +quiet +drop_after_count \
	    +verilator+rand+reset+2 +verilator+seed+$$seed; \
	done
	set -e; for seed in 1 2 3; do \
	  python3 $(MODEL) --mode loops --seed $$seed --out $(BUILD)/loops_$$seed; \
	  $(SIM) +dir=$(BUILD)/loops_$$seed +mode=loops +seed=$$seed; \
	done

# GATE LEVEL
# NETLIST is a netlist of mz_fetch at BTB_ENTRIES entries, such as the routed
# one of make pnr UNIT=mz_fetch PNR_SIZE=reduced at 8. It keeps the ports of
# the RTL but no parameter, and runs in place of the RTL with the Verilator cell
# models of dv/gls/run_gls.py. Every mode of test runs on GLS_SEEDS, program
# mode also quiet, without stale training and with the drop after a register
# count. Every run has its own log and the target fails unless all of them pass.
NETLIST ?=
GLS_SEEDS ?= 1 2 3
GLS_BUNDLES ?= $(BUNDLES)
GLS_SIM = $(BUILD)/gls_obj/tb_fetch

gls:
	@test -f "$(NETLIST)" || { echo "gls: no netlist '$(NETLIST)'"; exit 1; }
	rm -rf $(BUILD)/gls_obj
	mkdir -p $(BUILD)
	python3 $(REPO)/dv/gls/run_gls.py --cell-models > $(BUILD)/cells.f || { cat $(BUILD)/cells.f; exit 1; }
	verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -MAKEFLAGS "-s" -j 2 \
	  --top-module tb_fetch -GBtbEntries=$(BTB_ENTRIES) -DMZ_GLS -Mdir $(BUILD)/gls_obj -o tb_fetch \
	  $(REPO)/rtl/mz_pkg.sv $(NETLIST) -f $(BUILD)/cells.f $(TB) > $(BUILD)/build.log 2>&1 \
	  || { tail -30 $(BUILD)/build.log; exit 1; }
	@status=0; runs=0; \
	run() { \
	  name=$$1; shift; log=$(BUILD)/$$name.log; runs=$$((runs + 1)); start=$$(date +%s); \
	  $(GLS_SIM) "$$@" +verilator+rand+reset+2 > $$log 2>&1 || status=1; \
	  if grep -q "^tb_fetch: PASSED" $$log; then result=passed; else result=FAILED; status=1; fi; \
	  echo "gls: $$name $$result in $$(( $$(date +%s) - start )) s"; \
	  [ $$result = passed ] || grep "ERROR\|FAILED\|%Error\|%Fatal" $$log | head -5; \
	}; \
	for seed in $(GLS_SEEDS); do \
	  for mode in random throughput loops; do \
	    python3 $(MODEL) --mode $$mode --seed $$seed --out $(BUILD)/$${mode}_$$seed || status=1; \
	  done; \
	  python3 $(MODEL) --mode program --seed $$seed --bundles $(GLS_BUNDLES) --out $(BUILD)/program_$$seed || status=1; \
	  run random_$$seed +dir=$(BUILD)/random_$$seed +seed=$$seed +bundles=$(GLS_BUNDLES) +verilator+seed+$$seed; \
	  run throughput_$$seed +dir=$(BUILD)/throughput_$$seed +mode=throughput +seed=$$seed \
	    +bundles=100000 +verilator+seed+$$seed; \
	  run program_$$seed +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +bundles=$(GLS_BUNDLES) \
	    +verilator+seed+$$seed; \
	  run program_quiet_$$seed +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +quiet \
	    +verilator+seed+$$seed; \
	  run program_nostale_$$seed +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed \
	    +bundles=$(GLS_BUNDLES) +stale_rate=0 +verilator+seed+$$seed; \
	  run program_countdrop_$$seed +dir=$(BUILD)/program_$$seed +mode=program +seed=$$seed +quiet \
	    +drop_after_count +verilator+seed+$$seed; \
	  run loops_$$seed +dir=$(BUILD)/loops_$$seed +mode=loops +seed=$$seed +verilator+seed+$$seed; \
	done; \
	if [ $$status -ne 0 ]; then echo "gls: FAILED, logs in $(BUILD)"; exit 1; fi; \
	echo "gls: the netlist passed all $$runs runs of tb_fetch on seeds $(GLS_SEEDS) with $(BTB_ENTRIES) BTB entries"

synth:
	mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/synth.log -p \
	  "read_slang -D SYNTHESIS --top mz_fetch $(RTL); synth -flatten -top mz_fetch; \
	   check -assert; select -assert-none t:\$$dlatch t:\$$_DLATCH_*; tee -o $(BUILD)/synth_stat.txt stat"
	grep -i "cells" $(BUILD)/synth_stat.txt | head -1

clean:
	rm -rf $(BUILD)
