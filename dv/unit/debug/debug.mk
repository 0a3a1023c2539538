DEBUG_BUILD := $(BUILD)/debug
DEBUG_SEEDS ?= 1 2 3
DEBUG_RTL   := rtl/mz_pkg.sv rtl/debug/mz_debug.sv

DEBUG_VERILATE := verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "-s"

.PHONY: test-debug

test-debug: $(DEBUG_BUILD)/Vtb_debug
	verilator --lint-only -Wall rtl/lint.vlt $(DEBUG_RTL) --top-module mz_debug
	@status=0; \
	for seed in $(DEBUG_SEEDS); do \
	  $(DEBUG_BUILD)/Vtb_debug +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $(DEBUG_BUILD)/seed$$seed.log 2>&1 || status=1; \
	  grep "^tb_debug: seed\|PASSED\|FAILED\|ERROR\|%Error\|%Fatal" $(DEBUG_BUILD)/seed$$seed.log | head -20; \
	  grep -q "^PASSED" $(DEBUG_BUILD)/seed$$seed.log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-debug: FAILED, logs in $(DEBUG_BUILD)"; exit 1; fi; \
	echo "test-debug: debug testbench passes"

$(DEBUG_BUILD)/Vtb_debug: $(DEBUG_RTL) dv/unit/debug/tb_debug.sv
	mkdir -p $(DEBUG_BUILD)
	$(DEBUG_VERILATE) --Mdir $(DEBUG_BUILD) -o Vtb_debug --top-module tb_debug \
	  $^ > $(DEBUG_BUILD)/build.log 2>&1 || (tail -20 $(DEBUG_BUILD)/build.log; exit 1)
