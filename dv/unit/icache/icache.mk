BUILD ?= build
ICACHE_BUILD := $(BUILD)/icache
ICACHE_SEEDS ?= 1 2 3

ICACHE_RTL := \
	rtl/mz_pkg.sv \
	rtl/common/mz_ram_sp.sv \
	rtl/cache/mz_axi_arb.sv \
	rtl/cache/mz_icache_regs.sv \
	rtl/cache/mz_icache_walk.sv \
	rtl/cache/mz_icache_victim.sv \
	rtl/mpu/mz_mpu_check.sv \
	rtl/cache/mz_icache_fill.sv \
	rtl/cache/mz_icache.sv

.PHONY: test-icache lint-icache

test-icache: $(ICACHE_BUILD)/Vtb_icache
	@status=0; \
	for seed in $(ICACHE_SEEDS); do \
		log=$(ICACHE_BUILD)/seed$$seed.log; \
		$(ICACHE_BUILD)/Vtb_icache +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 || status=1; \
		grep "^tb_icache\|ERROR\|%Error\|%Fatal" $$log | head -20; \
		grep -q "tb_icache: PASSED" $$log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-icache: FAILED, logs in $(ICACHE_BUILD)"; exit 1; fi; \
	echo "test-icache: passed on seeds $(ICACHE_SEEDS)"

$(ICACHE_BUILD)/Vtb_icache: $(ICACHE_RTL) dv/unit/icache/tb_icache.sv
	@mkdir -p $(ICACHE_BUILD)
	verilator --binary --timing --assert --x-initial unique --x-assign unique --build-jobs 2 \
		-Wno-fatal -Wno-lint -Wno-style --top-module tb_icache -Mdir $(ICACHE_BUILD)/obj \
		-o ../Vtb_icache $(ICACHE_RTL) dv/unit/icache/tb_icache.sv > $(ICACHE_BUILD)/build.log 2>&1 \
		|| (tail -30 $(ICACHE_BUILD)/build.log; exit 1)

lint-icache:
	verilator --lint-only -Wall --timing rtl/lint.vlt $(ICACHE_RTL) --top-module mz_icache
	verilator --lint-only -Wall --timing rtl/lint.vlt rtl/mz_pkg.sv rtl/cache/mz_axi_arb.sv --top-module mz_axi_arb
	slang -q --top mz_icache $(ICACHE_RTL)
	@echo "lint-icache: verilator and slang clean"
