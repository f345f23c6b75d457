# ==============================================================================
# config.mk : layout of the reduced configuration on ASAP7
# ==============================================================================

HF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(HF_ROOT)/pnr/units.mk

# One unit of the reduced configuration at a time, or the whole block
export HF_UNIT         ?= hf_top
export HF_MODULE       ?= $(call hf_module,$(HF_UNIT))

# The whole block takes the netlist of the block's own synthesis and every core
ifeq ($(HF_UNIT),hf_top)
export HF_NETLIST      ?= $(HF_ROOT)/build/syn/reduced/hf_top.v
export NUM_CORES       ?= $(shell nproc)

# Timing repair is skipped after the clock tree and after global routing. The
# placed block misses the clock by several nanoseconds on the paths to and from
# the array macros, which repair cannot close, and the repair after the clock
# tree took the run past the memory the machine had free. A clock missed by that
# much also stops the detailed router after the repair of global routing.
export SKIP_CTS_REPAIR_TIMING  ?= 1
export SKIP_INCREMENTAL_REPAIR ?= 1
endif

export PLATFORM        = asap7
export DESIGN_NAME     = $(HF_MODULE)
export DESIGN_NICKNAME = $(HF_UNIT)

# The netlist comes from synthesis of the unit in the reduced configuration
export HF_NETLIST          ?= $(HF_ROOT)/build/syn/reduced-$(HF_UNIT)/$(HF_MODULE).v
export VERILOG_FILES        = $(HF_NETLIST)
export SYNTH_NETLIST_FILES  = $(HF_NETLIST)
export SDC_FILE             = $(HF_ROOT)/syn/hf_top.sdc

# ------------------------------------------------------------------------------
# Memory macros
# ------------------------------------------------------------------------------

# Every RAM and register file that the wrapper's tile choice can pick
HF_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
            fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
            fakeram7_64x21 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach m,$(HF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(HF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Macro pins off the M5 tracks, so that the router reaches them along M4
export POST_MACRO_PLACE_TCL = $(HF_ROOT)/pnr/macro_align.tcl

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan, placement, repair
# ------------------------------------------------------------------------------

export CORE_UTILIZATION  ?= $(or $(HF_UTILIZATION_$(HF_UNIT)),40)
export PLACE_DENSITY     ?= 0.60
export HOLD_SLACK_MARGIN ?= 5
export NUM_CORES         ?= 3

# Units have many ports for their area, so pins take every track
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# Per-corner slack after the clock tree, after global routing and at the end,
# and unrouted nets, for the report check
export POST_CTS_TCL          = $(HF_ROOT)/pnr/cts_report.tcl
export POST_GLOBAL_ROUTE_TCL = $(HF_ROOT)/pnr/grt_report.tcl
export POST_FINAL_REPORT_TCL = $(HF_ROOT)/pnr/signoff.tcl
