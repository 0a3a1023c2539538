REPO ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit_fetch
SEEDS ?= 1 2 3 4 5 6 7 8
BUNDLES ?= 40000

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

.PHONY: all lint test synth clean

all: lint test synth

lint:
	verilator --lint-only -Wall $(CURDIR)/lint.vlt --top-module mz_fetch $(RTL)
	slang --top mz_fetch $(RTL)

$(SIM): $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert --x-assign unique --x-initial unique -Wall -Wno-fatal $(CURDIR)/lint.vlt -j 4 \
	  --top-module tb_fetch -Mdir $(BUILD)/obj -o tb_fetch $(RTL) $(TB) > $(BUILD)/build.log 2>&1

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

synth:
	mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/synth.log -p \
	  "read_slang -D SYNTHESIS --top mz_fetch $(RTL); synth -flatten -top mz_fetch; \
	   check -assert; select -assert-none t:\$$dlatch t:\$$_DLATCH_*; tee -o $(BUILD)/synth_stat.txt stat"
	grep -i "cells" $(BUILD)/synth_stat.txt | head -1

clean:
	rm -rf $(BUILD)
