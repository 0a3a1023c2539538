BUILD  ?= build
PYTHON ?= python3

EXU_BUILD   := $(BUILD)/exu
EXU_DV      := dv/unit/exu
EXU_RTL     := rtl/core/exu
EXU_PKG     := rtl/mz_pkg.sv
EXU_UNITS   := alu mul32 dmac xshift
EXU_COUNT   ?= 100000
EXU_SEED    ?= 0
EXU_VECTORS := $(EXU_BUILD)/vectors

EXU_VERILATE := verilator --cc --exe --build --assert -O2 -Wno-fatal \
  -CFLAGS "-O2 -I$(abspath $(EXU_DV))" -MAKEFLAGS "-s"

.PHONY: test-exu lint-exu synth-exu

test-exu: $(foreach unit,$(EXU_UNITS),$(EXU_BUILD)/$(unit)/Vmz_$(unit))
	$(PYTHON) $(EXU_DV)/exu_model.py --out $(EXU_VECTORS) --count $(EXU_COUNT) --seed $(EXU_SEED)
	@status=0; \
	for unit in $(EXU_UNITS); do \
	  $(EXU_BUILD)/$$unit/Vmz_$$unit $(EXU_VECTORS)/$$unit.vec $$(( $(EXU_SEED) + 1 )) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-exu: FAILED"; exit 1; fi; \
	echo "test-exu: all units match the model"

define EXU_SIM_RULE
$(EXU_BUILD)/$(1)/Vmz_$(1): $(EXU_RTL)/mz_$(1).sv $(EXU_PKG) $(EXU_DV)/tb_$(1).cpp $(EXU_DV)/exu_tb.h
	mkdir -p $(EXU_BUILD)/$(1)
	$(EXU_VERILATE) --Mdir $(EXU_BUILD)/$(1) --top-module mz_$(1) -o Vmz_$(1) \
	  $(EXU_PKG) $(EXU_RTL)/mz_$(1).sv $(abspath $(EXU_DV)/tb_$(1).cpp) \
	  > $(EXU_BUILD)/$(1)/build.log 2>&1 || (cat $(EXU_BUILD)/$(1)/build.log; exit 1)
endef

$(foreach unit,$(EXU_UNITS),$(eval $(call EXU_SIM_RULE,$(unit))))

lint-exu:
	@for unit in $(EXU_UNITS); do \
	  verilator --lint-only -Wall $(EXU_DV)/lint.vlt $(EXU_PKG) $(EXU_RTL)/mz_$$unit.sv \
	    --top-module mz_$$unit || exit 1; \
	  slang -q $(EXU_PKG) $(EXU_RTL)/mz_$$unit.sv --top mz_$$unit || exit 1; \
	done
	@echo "lint-exu: verilator and slang clean"

synth-exu:
	mkdir -p $(EXU_BUILD)/synth
	@for unit in $(EXU_UNITS); do \
	  yosys -q -l $(EXU_BUILD)/synth/mz_$$unit.log -p "read_slang -D SYNTHESIS $(EXU_PKG) \
	    $(EXU_RTL)/mz_$$unit.sv --top mz_$$unit; synth -flatten -top mz_$$unit; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr t:\$$_DLATCH* t:\$$_SR_*; \
	    tee -o $(EXU_BUILD)/synth/mz_$$unit.stat stat" || exit 1; \
	  echo "synth-exu: mz_$$unit has no latch"; \
	done
