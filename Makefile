BUILD    ?= build
TEST     ?=
SEED     ?=
PYTHON   ?= python3
export TMPDIR ?= /tmp

RTL_F    := rtl/mz_dsp.f
TOP      := mz_dsp

VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint.vlt -f $(RTL_F) --top-module $(TOP)
SLANG_LINT     := slang -q -f $(RTL_F) --top $(TOP)

.PHONY: all lint test test-top test-core test-faults test-unit test-model elab model synth pnr pnr-table gls mutants mutants-ci \
	mutants-draw clean
.PHONY: coverage test-suite axi-selftest test-fewer-channels
.PHONY: formal formal-prove formal-sim

all: lint test elab

# LINT
lint:
	$(VERILATOR_LINT)
	$(SLANG_LINT)
	@echo "lint: verilator and slang clean on $(RTL_F)"

# TESTS
-include dv/unit/exu/exu.mk
-include dv/unit/mem.mk
-include dv/unit/host/host.mk
-include dv/unit/fetch/fetch.mk
-include dv/unit/icache/icache.mk
-include dv/unit/dma/dma.mk
-include dv/unit/dcache/dcache.mk
-include dv/unit/irq/irq.mk
-include dv/unit/mpu/mpu.mk
-include dv/unit/debug/debug.mk

RUN_ARGS := $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

ifeq ($(TEST),)
test: test-unit test-suite
else
test: test-top
endif

test-unit: test-model test-exu test-mem test-host test-fetch test-fetch-reduced test-icache test-dma test-dma-reduced test-dcache \
	test-irq test-mpu test-debug test-fewer-channels test-dma-checks

test-model:
	MZ_MODEL_BUILD=$(abspath $(BUILD))/model $(PYTHON) -m unittest discover -s dv/model/tests
	$(PYTHON) -m unittest discover -s dv/asm/tests
	$(PYTHON) -m unittest discover -s dv/gen/tests

test-top:
	BUILD=$(abspath $(BUILD)) $(PYTHON) dv/run_tests.py $(RUN_ARGS)

# Deliberate faults in a copy of the RTL that the lockstep write checks must catch
test-faults:
	$(PYTHON) dv/tests/run_faults.py --build $(BUILD)/faults --jobs 1

# Lockstep subset for the mutants of the core pipeline
test-core:
	BUILD=$(abspath $(BUILD)) $(PYTHON) dv/run_tests.py --suite dv/tests/core_smoke.txt

# Lockstep cases on a build with two DMA channels, in a build folder of its own
test-fewer-channels:
	BUILD=$(abspath $(BUILD))/fewer_channels MZ_VERILATOR_FLAGS="-GBuiltChannels=2" \
	  $(PYTHON) dv/run_tests.py --suite dv/tests/fewer_channels.txt --jobs 2

# COVERAGE
# The whole suite runs once, on a testbench built with line coverage, and its
# figures are checked in the same target. The runs share make's -j count, or
# take every core when make has none.
COVERAGE_JOBS ?= $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),$(shell nproc))

test-suite:
	BUILD=$(abspath $(BUILD)) $(PYTHON) dv/run_tests.py --coverage --jobs $(COVERAGE_JOBS) $(RUN_ARGS)
	$(PYTHON) dv/coverage/report.py --build $(abspath $(BUILD))/coverage

coverage: test-suite

# AXI CHECKER SELF-TEST
# Deliberate faults on the master ports of a scratch testbench, and every rule must fire.
axi-selftest:
	$(PYTHON) dv/axi_selftest/run_axi_selftest.py --build $(abspath $(BUILD)) --jobs 2

# ELABORATION CHECK
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net, no reset used as data"

# FORMAL
# formal-prove runs every harness in dv/formal with SymbiYosys, and formal-sim
# runs the same harnesses in Verilator with random stimulus.
formal: formal-prove formal-sim

formal-prove:
	$(PYTHON) dv/formal/run_formal.py prove --build $(BUILD)

formal-sim:
	$(PYTHON) dv/formal/run_formal.py sim --build $(BUILD)

# MODEL CHECKING (outside CI)
-include dv/murphi/model.mk

# SYNTHESIS AND LAYOUT (outside CI)
# make pnr lays out one unit, named by UNIT, and make pnr-table gives the row of
# every unit laid out so far in the same build folder.
PNR_UNITS ?= mz_fetch mz_issue mz_exu mz_lsu mz_tcm mz_icache mz_dcache mz_dcache_mshr mz_dcache_wb mz_axi_arb \
	mz_mpu mz_irq mz_dma mz_host mz_debug

synth:
	mkdir -p $(BUILD)/synth
	syn/synth.sh $(BUILD)/synth

pnr:
	@test -n "$(UNIT)" || { echo "pnr: name the unit, make pnr UNIT=<module>" >&2; exit 2; }
	mkdir -p $(BUILD)/pnr
	syn/pnr.sh $(BUILD)/pnr

pnr-table:
	$(PYTHON) syn/pnr_table.py --build $(BUILD)/pnr $(PNR_UNITS)

# GATE LEVEL (outside CI)
# Without UNIT the netlist of make synth runs as the whole top. With UNIT the
# netlist of make pnr runs in place of that unit inside the RTL top. UNIT may
# name several units, separated by commas, which then run in one build.
GLS_TEST ?= fir64
comma := ,
space := $(subst ,, )
GLS_UNIT_NETLISTS = $(foreach unit,$(subst $(comma),$(space),$(UNIT)),$(BUILD)/pnr/results/asap7/$(unit)/base/6_final.v)
GLS_NETLIST ?= $(if $(UNIT),$(subst $(space),$(comma),$(strip $(GLS_UNIT_NETLISTS))),$(BUILD)/synth/results/asap7/mz_dsp/base/1_2_yosys.v)

gls:
	$(PYTHON) dv/gls/run_gls.py --unit $(or $(UNIT),mz_dsp) --netlist $(GLS_NETLIST) --test $(GLS_TEST) \
	  --build $(abspath $(BUILD))/gls

# MUTATION
# mutants-ci runs the rows of the units listed in dv/mutants/ci_units.txt.
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --all --build $(BUILD)/mutants

mutants-ci:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
