export PLATFORM        = asap7
export DESIGN_NAME     ?= mz_dsp
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

MZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MZ_FILE_LIST := $(MZ_ROOT)/rtl/mz_dsp.f

# SOURCES
# Paths in the file list are relative to the repository root. Without a list,
# every unit is read, packages first.
ifneq ($(wildcard $(MZ_FILE_LIST)),)
  export VERILOG_FILES = $(addprefix $(MZ_ROOT)/,$(filter %.sv %.v, \
      $(shell sed -e 's://.*$$::' -e 's:#.*$$::' $(MZ_FILE_LIST))))
else
  export VERILOG_FILES = $(MZ_ROOT)/rtl/mz_pkg.sv \
      $(MZ_ROOT)/rtl/core/mz_issue_pkg.sv \
      $(filter-out %_pkg.sv,$(sort $(wildcard $(MZ_ROOT)/rtl/common/*.sv \
          $(MZ_ROOT)/rtl/core/*.sv $(MZ_ROOT)/rtl/core/*/*.sv \
          $(MZ_ROOT)/rtl/mem/*.sv $(MZ_ROOT)/rtl/host/*.sv))) \
      $(MZ_ROOT)/rtl/mz_dsp.sv
endif

export VERILOG_DEFINES    = -D SYNTHESIS -D MZ_ASAP7_MACROS
export SDC_FILE           = $(MZ_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# The platform adder map is switched off to leave carry chains to ABC.
export ADDER_MAP_FILE     :=

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM MACROS
MZ_MACROS = fakeram_256x128 fakeram7_2048x39 fakeram7_256x32

export ADDITIONAL_LEFS = $(foreach macro,$(MZ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# On the outputs of mz_issue, detailed routing took up to 3.2 ps of hold slack
# from the estimate that the repair after global routing had seen, so every
# repair aims 10 ps past zero hold slack. mz_issue also aims 20 ps past zero
# setup slack, because its input-to-output path from dbg_i to dbg_o ended at
# 0.5 ps.
export HOLD_SLACK_MARGIN = 10
ifeq ($(DESIGN_NAME),mz_issue)
  export SETUP_SLACK_MARGIN = 20
endif

# CLOCK TREE
# Once the tree is built, syn/io_reference.tcl refers the port delays to the
# clock pin of a unit register and runs the repair that the flow would run.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(MZ_ROOT)/syn/io_reference.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO  = 2 2
# mz_tcm is 48 macros and little logic, which the macro placer spread over a
# die of 586 um. syn/tcm_macros.tcl places them in fixed arrays instead, and
# the die is sized from those arrays (four quadrants of 196.6 um, a 4 um ring,
# a spine of 20.6 um and a band of 40.6 um) rather than from a utilization.
ifeq ($(DESIGN_NAME),mz_tcm)
  export CORE_UTILIZATION    =
  export DIE_AREA            = 0 0 426 388
  export CORE_AREA           = 2 2 424 386
  export MACRO_PLACEMENT_TCL = $(MZ_ROOT)/syn/tcm_macros.tcl
  export IO_CONSTRAINTS      = $(MZ_ROOT)/syn/tcm_pins.tcl
endif
# mz_host has 1,680 port bits and wide register read muxes. At 40% (a die of
# about 92 um) detailed routing had not converged after an hour, so it gets a
# larger die and a lower placement density.
ifeq ($(DESIGN_NAME),mz_host)
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY    = 0.50
endif
# mz_lsu left 2,044 violations after three detailed routing passes at 40%,
# on a die of 113 um, mostly shorts on M2 and M4, so it gets them as well.
ifeq ($(DESIGN_NAME),mz_lsu)
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY    = 0.50
endif
# mz_mpu left 6,894 violations after the first detailed routing pass at 40%,
# on a die of 83 um, so it gets the settings of mz_host.
ifeq ($(DESIGN_NAME),mz_mpu)
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY    = 0.50
endif
# mz_issue has 6,604 port bits. The die of 40% has 5,312 pin positions at the
# default spacing of two tracks, so its pins are placed one track apart.
ifeq ($(DESIGN_NAME),mz_issue)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# REDUCED SIZES
# With PNR_SIZE=reduced a unit past about 40,000 cells is built with fewer BTB
# entries, a smaller D-cache or fewer DMA channels and buffer slots, to cut the
# memory its layout needs.
ifeq ($(PNR_SIZE),reduced)
  ifeq ($(DESIGN_NAME),mz_fetch)
    export VERILOG_TOP_PARAMS = Cfg mz_pkg::mz_layout_cfg(8,16384)
  # At 8 KB mz_dcache is still 68,294 cells, so its MSHRs and write-back buffer
  # are cut out and laid out on their own at full size (UNIT=mz_dcache_mshr and
  # UNIT=mz_dcache_wb). Their pins become ports with the usual budgets.
  else ifeq ($(DESIGN_NAME),mz_dcache)
    export VERILOG_TOP_PARAMS     = Cfg mz_pkg::mz_layout_cfg(64,8192)
    export MZ_CUT_INSTANCES       = u_mshr u_wb
    export SYNTH_CANONICALIZE_TCL = $(MZ_ROOT)/syn/cut.tcl
  else ifeq ($(DESIGN_NAME),mz_dma)
    export VERILOG_TOP_PARAMS = Cfg mz_pkg::MzDmaLayoutCfg BufSlots 2
  endif
endif
