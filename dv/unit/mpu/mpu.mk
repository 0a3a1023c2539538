MPU_BUILD := $(BUILD)/mpu
MPU_SEEDS ?= 1 2 3 4
MPU_RTL   := rtl/mz_pkg.sv rtl/mpu/mz_mpu_check.sv rtl/mpu/mz_mpu.sv

MPU_VERILATE := verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "-s"

.PHONY: test-mpu

test-mpu: $(MPU_BUILD)/Vtb_mpu
	verilator --lint-only -Wall rtl/lint.vlt $(MPU_RTL) --top-module mz_mpu
	verilator --lint-only -Wall rtl/lint.vlt $(MPU_RTL) --top-module mz_mpu_check
	@status=0; \
	for seed in $(MPU_SEEDS); do \
	  $(MPU_BUILD)/Vtb_mpu +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $(MPU_BUILD)/seed$$seed.log 2>&1 || status=1; \
	  grep "^tb_mpu: seed\|PASSED\|FAILED\|ERROR\|%Error\|%Fatal" $(MPU_BUILD)/seed$$seed.log | head -20; \
	  grep -q "^PASSED" $(MPU_BUILD)/seed$$seed.log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-mpu: FAILED, logs in $(MPU_BUILD)"; exit 1; fi; \
	echo "test-mpu: MPU testbench passes"

$(MPU_BUILD)/Vtb_mpu: $(MPU_RTL) dv/unit/mpu/tb_mpu.sv
	mkdir -p $(MPU_BUILD)
	$(MPU_VERILATE) --Mdir $(MPU_BUILD) -o Vtb_mpu --top-module tb_mpu \
	  $^ > $(MPU_BUILD)/build.log 2>&1 || (tail -20 $(MPU_BUILD)/build.log; exit 1)
