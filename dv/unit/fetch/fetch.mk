.PHONY: test-fetch test-fetch-reduced
test-fetch:
	$(MAKE) -C dv/unit/fetch lint test BUILD=$(abspath $(BUILD))/fetch

# The RTL at the configuration of the reduced layout, mz_layout_cfg(8,16384),
# on the seeds and modes of test-fetch
test-fetch-reduced:
	$(MAKE) -C dv/unit/fetch test BUILD=$(abspath $(BUILD))/fetch_reduced BTB_ENTRIES=8

# GATE LEVEL
# The routed netlist of make pnr UNIT=mz_fetch PNR_SIZE=reduced has 8 BTB
# entries, so it cannot replace the 64-entry mz_fetch of the lockstep top. It
# runs in tb_fetch at its own size instead, on FETCH_GLS_SEEDS of every mode
# (see the gls target of dv/unit/fetch/Makefile).
FETCH_GLS_NETLIST ?= $(BUILD)/pnr/results/asap7/mz_fetch/base/6_final.v
FETCH_GLS_SEEDS ?= 1 2 3
FETCH_GLS_BUNDLES ?= 40000
FETCH_GLS_BUILD ?= $(BUILD)/fetch_gls

.PHONY: gls-fetch-reduced
gls-fetch-reduced:
	@test -f $(FETCH_GLS_NETLIST) || { echo "gls-fetch-reduced: no netlist $(FETCH_GLS_NETLIST)"; exit 1; }
	$(MAKE) -C dv/unit/fetch gls NETLIST=$(abspath $(FETCH_GLS_NETLIST)) BTB_ENTRIES=8 \
	  GLS_SEEDS="$(FETCH_GLS_SEEDS)" GLS_BUNDLES=$(FETCH_GLS_BUNDLES) BUILD=$(abspath $(FETCH_GLS_BUILD))
