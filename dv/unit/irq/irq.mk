IRQ_BUILD := $(BUILD)/irq
IRQ_SEEDS ?= 1 2 3
IRQ_CYCLES ?= 200000

IRQ_RTL := \
	rtl/mz_pkg.sv \
	rtl/irq/mz_irq_arb.sv \
	rtl/irq/mz_irq.sv

IRQ_TB := dv/unit/irq/tb_mz_irq.sv

.PHONY: test-irq lint-irq

test-irq: $(IRQ_BUILD)/Vtb_mz_irq
	@status=0; \
	for seed in $(IRQ_SEEDS); do \
		log=$(IRQ_BUILD)/seed$$seed.log; \
		$(IRQ_BUILD)/Vtb_mz_irq +seed=$$seed +cycles=$(IRQ_CYCLES) > $$log 2>&1 || status=1; \
		grep "^tb_mz_irq\|ERROR\|%Error\|%Fatal" $$log | head -20; \
		grep -q "^tb_mz_irq: PASSED" $$log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-irq: FAILED, logs in $(IRQ_BUILD)"; exit 1; fi; \
	echo "test-irq: passed on seeds $(IRQ_SEEDS)"

$(IRQ_BUILD)/Vtb_mz_irq: $(IRQ_RTL) $(IRQ_TB)
	@mkdir -p $(IRQ_BUILD)
	verilator --binary --timing --assert --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_mz_irq -Mdir $(IRQ_BUILD)/obj -o ../Vtb_mz_irq \
		$(IRQ_RTL) $(IRQ_TB)

lint-irq:
	verilator --lint-only -Wall --top-module mz_irq rtl/lint.vlt $(IRQ_RTL)
	slang -q --top mz_irq $(IRQ_RTL)
	@echo "lint-irq: verilator and slang clean"
