BUILD  ?= build

MEM_BUILD := $(BUILD)/mem
MEM_SEEDS ?= 1 2 3
MEM_PKG   := rtl/mz_pkg.sv
MEM_RAM   := rtl/common/mz_ram_sp.sv
TCM_RTL   := rtl/mem/mz_dtcm.sv rtl/mem/mz_itcm.sv rtl/mem/mz_tcm.sv
ARB_RTL   := rtl/mem/mz_sys_arb.sv
LSU_RTL   := rtl/core/mz_lsu_pkg.sv rtl/core/mz_agu.sv rtl/core/mz_store_buffer.sv rtl/mpu/mz_mpu_check.sv \
  rtl/core/mz_lsu_ex1.sv rtl/core/mz_lsu_port.sv rtl/core/mz_lsu.sv
MEM_VLT   := dv/unit/tcm/lint.vlt

# Flops and RAMs start from random values
MEM_RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$$seed

MEM_VERILATE := verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "-s"

.PHONY: test-mem lint-mem synth-mem

test-mem: $(MEM_BUILD)/tcm/Vtb_tcm $(MEM_BUILD)/lsu/Vtb_lsu $(MEM_BUILD)/arb/Vtb_sys_arb
	@status=0; \
	for seed in $(MEM_SEEDS); do \
	  $(MEM_BUILD)/arb/Vtb_sys_arb +seed=$$seed $(MEM_RANDOM_INIT) > $(MEM_BUILD)/arb/seed$$seed.log 2>&1 || status=1; \
	  grep "^tb_sys_arb: seed\|PASSED\|FAILED" $(MEM_BUILD)/arb/seed$$seed.log; \
	  $(MEM_BUILD)/tcm/Vtb_tcm +seed=$$seed $(MEM_RANDOM_INIT) > $(MEM_BUILD)/tcm/seed$$seed.log 2>&1 || status=1; \
	  grep "^tb_tcm: seed\|PASSED\|FAILED" $(MEM_BUILD)/tcm/seed$$seed.log; \
	  $(MEM_BUILD)/lsu/Vtb_lsu +seed=$$seed $(MEM_RANDOM_INIT) > $(MEM_BUILD)/lsu/seed$$seed.log 2>&1 || status=1; \
	  grep "^tb_lsu: seed\|PASSED\|FAILED" $(MEM_BUILD)/lsu/seed$$seed.log; \
	  grep -q "^tb_lsu: PASSED" $(MEM_BUILD)/lsu/seed$$seed.log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-mem: FAILED, logs in $(MEM_BUILD)"; exit 1; fi; \
	echo "test-mem: TCM and LSU testbenches pass"

$(MEM_BUILD)/tcm/Vtb_tcm: $(MEM_PKG) $(MEM_RAM) $(TCM_RTL) dv/unit/tcm/tb_tcm.sv
	mkdir -p $(MEM_BUILD)/tcm
	$(MEM_VERILATE) --Mdir $(MEM_BUILD)/tcm -o Vtb_tcm --top-module tb_tcm \
	  $^ > $(MEM_BUILD)/tcm/build.log 2>&1 || (tail -20 $(MEM_BUILD)/tcm/build.log; exit 1)

$(MEM_BUILD)/lsu/Vtb_lsu: $(MEM_PKG) $(MEM_RAM) $(TCM_RTL) $(LSU_RTL) dv/unit/lsu/tb_lsu.sv
	mkdir -p $(MEM_BUILD)/lsu
	$(MEM_VERILATE) --Mdir $(MEM_BUILD)/lsu -o Vtb_lsu --top-module tb_lsu \
	  $^ > $(MEM_BUILD)/lsu/build.log 2>&1 || (tail -20 $(MEM_BUILD)/lsu/build.log; exit 1)

$(MEM_BUILD)/arb/Vtb_sys_arb: $(MEM_PKG) $(ARB_RTL) dv/unit/tcm/tb_sys_arb.sv
	mkdir -p $(MEM_BUILD)/arb
	$(MEM_VERILATE) --Mdir $(MEM_BUILD)/arb -o Vtb_sys_arb --top-module tb_sys_arb \
	  $^ > $(MEM_BUILD)/arb/build.log 2>&1 || (tail -20 $(MEM_BUILD)/arb/build.log; exit 1)

lint-mem:
	verilator --lint-only -Wall $(MEM_VLT) $(MEM_PKG) $(MEM_RAM) $(TCM_RTL) --top-module mz_tcm
	verilator --lint-only -Wall $(MEM_VLT) $(MEM_PKG) $(ARB_RTL) --top-module mz_sys_arb
	verilator --lint-only -Wall $(MEM_VLT) $(MEM_PKG) $(LSU_RTL) --top-module mz_lsu
	slang -q $(MEM_PKG) $(MEM_RAM) $(TCM_RTL) --top mz_tcm
	slang -q $(MEM_PKG) $(ARB_RTL) --top mz_sys_arb
	slang -q $(MEM_PKG) $(LSU_RTL) --top mz_lsu
	@echo "lint-mem: verilator and slang clean"

# The RAMs map to the platform macros, read from their liberty files as black boxes.
MEM_MACRO_LIBS = $(foreach macro,fakeram_256x128 fakeram7_2048x39,\
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

synth-mem:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)/platforms/asap7" || \
	  { echo "synth-mem: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	mkdir -p $(MEM_BUILD)/synth
	@for top in mz_tcm mz_lsu mz_sys_arb; do \
	  TMPDIR=/tmp yosys -q -l $(MEM_BUILD)/synth/$$top.log -p "read_liberty -lib $(MEM_MACRO_LIBS); \
	    read_slang -D SYNTHESIS -D MZ_ASAP7_MACROS $(MEM_PKG) $(MEM_RAM) $(TCM_RTL) $(ARB_RTL) \
	    $(LSU_RTL) --top $$top; synth -flatten -top $$top; \
	    select -assert-none t:\$$dlatch* t:\$$_DLATCH*; tee -o $(MEM_BUILD)/synth/$$top.stat stat" \
	    || exit 1; \
	  echo "synth-mem: $$top has no latch"; \
	done
