# ============================================================================
# config.mk
# Layout settings shared by every unit
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(or $(PNR_SDC),$(dir $(DESIGN_CONFIG))vmt_top.sdc)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Memory macros
# ----------------------------------------------------------------------------
RAM_SHAPES = 256x32 128x64 256x256 64x256 2048x39

export ADDITIONAL_LEFS  = $(foreach shape,$(RAM_SHAPES),$(PLATFORM_DIR)/lef/fakeram7_$(shape).lef)
export ADDITIONAL_LIBS  = $(foreach shape,$(RAM_SHAPES),$(PLATFORM_DIR)/lib/NLDM/fakeram7_$(shape).lib)
export MACRO_PLACE_HALO = 2 2

# The fake macros have no layout, so their cells are left empty in the GDS.
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export PLACE_DENSITY     = 0.60

# A unit whose ports outnumber the pin places on the edge of a 45 % core
# sets PNR_DIE_SIDE in um and takes its pins on every track of M4 to M7. A die
# grown until the default pin places suffice made a clock tree so long that
# hold could not be repaired.
ifeq ($(PNR_DIE_SIDE),)
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
else
PNR_CORE_SIDE           := $(shell expr $(PNR_DIE_SIDE) - 2)
export DIE_AREA          = 0 0 $(PNR_DIE_SIDE) $(PNR_DIE_SIDE)
export CORE_AREA         = 2 2 $(PNR_CORE_SIDE) $(PNR_CORE_SIDE)
export IO_PLACER_H       = M4 M6
export IO_PLACER_V       = M5 M7
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0

# The reset release is timed from clock tree synthesis on, after placement has
# buffered the reset net, so that the later repairs size that tree for
# recovery and removal.
export PRE_CTS_TCL       = $(dir $(DESIGN_CONFIG))vmt_reset.sdc

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
