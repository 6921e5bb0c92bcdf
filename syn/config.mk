# ---------------------------------------------------------------------------
# config.mk : layout settings for the ASAP7 flow
# ---------------------------------------------------------------------------
# One configuration serves tmg_top and every unit. The caller gives
# DESIGN_NAME and NETLIST, the synthesized netlist of that top.

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(SYN_DIR)/units.mk

# ===========================================================================
# Design
# ===========================================================================
export PLATFORM            = asap7
export DESIGN_NAME        ?= tmg_top
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE            = $(SYN_DIR)/tmg.sdc

# ===========================================================================
# Corners
# ===========================================================================
# WC is SS at 0.63 V and 100 C, BC is FF at 0.77 V and 25 C. The fakeram
# libraries have one corner only, so the macros keep the same timing in both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ===========================================================================
# Macros
# ===========================================================================
MACROS                 = fakeram_256x128 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# A 10 um halo keeps the channel in front of the fakeregfile pins, which
# line one long side, wide enough to route. Two columns placed 3 or 7 um
# apart left over 400 router violations at those pins.
export MACRO_PLACE_HALO = 10 10

# ===========================================================================
# Floorplan and placement
# ===========================================================================
export CORE_UTILIZATION   = $(or $(UNIT_UTILIZATION_$(DESIGN_NAME)),45)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# ===========================================================================
# Hooks
# ===========================================================================
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
