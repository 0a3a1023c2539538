DCACHE_BUILD := $(BUILD)/dcache
DCACHE_SEEDS ?= 1 2 3
DCACHE_RTL   := rtl/mz_pkg.sv rtl/common/mz_ram_sp.sv rtl/cache/mz_dcache_wb.sv \
  rtl/cache/mz_dcache_regs.sv rtl/cache/mz_dcache_mshr.sv rtl/cache/mz_dcache.sv

.PHONY: test-dcache lint-dcache

test-dcache: $(DCACHE_BUILD)/Vtb_dcache
	@status=0; \
	for seed in $(DCACHE_SEEDS); do \
	  $(DCACHE_BUILD)/Vtb_dcache +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $(DCACHE_BUILD)/seed$$seed.log 2>&1 || status=1; \
	  grep "^tb_dcache: seed\|PASSED\|FAILED" $(DCACHE_BUILD)/seed$$seed.log || status=1; \
	  grep -q "^tb_dcache: PASSED" $(DCACHE_BUILD)/seed$$seed.log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-dcache: FAILED, logs in $(DCACHE_BUILD)"; exit 1; fi; \
	echo "test-dcache: D-cache testbench passes"

$(DCACHE_BUILD)/Vtb_dcache: $(DCACHE_RTL) dv/unit/dcache/tb_dcache.sv
	mkdir -p $(DCACHE_BUILD)
	verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "-s" \
	  --Mdir $(DCACHE_BUILD) -o Vtb_dcache --top-module tb_dcache \
	  $^ > $(DCACHE_BUILD)/build.log 2>&1 || (tail -20 $(DCACHE_BUILD)/build.log; exit 1)

lint-dcache:
	verilator --lint-only -Wall rtl/lint.vlt $(DCACHE_RTL) --top-module mz_dcache
	slang -q $(DCACHE_RTL) --top mz_dcache
	@echo "lint-dcache: verilator and slang clean"
