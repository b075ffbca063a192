# =============================================================================
# config.mk : layout of one unit for ASAP7 at 480 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# PNR_UNIT names the module, PNR_NETLIST its synthesized netlist
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# Port delays move to each corner's clock tree once the netlist is read.
# The release of rst_ni is timed from the end of the floorplan.
PNR_CONFIG_DIR           := $(dir $(lastword $(MAKEFILE_LIST)))
export POST_SYNTH_TCL     = $(PNR_CONFIG_DIR)ports.tcl
export POST_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)reset.tcl

# -----------------------------------------------------------------------------
# Memories
# -----------------------------------------------------------------------------

PNR_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
             fakeram7_256x32 fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Columns with the pin edges facing open channels
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)macros.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 30
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# The playout's slot metadata memory is 128 register files whose read data
# meet in one 128-to-1 selection. Its banks are ordered by the cells that
# their read data share, and its ports lie on the right edge, so the logic
# stays beside the macro columns rather than between them. The channels are
# wide enough for rows with taps beside the pin edges.
ifeq ($(PNR_UNIT),sps_playout)
export CORE_UTILIZATION = 20
export PLACE_DENSITY    = 0.50
export MACRO_ORDER      = connectivity
export MACRO_CHANNEL    = 18.0
export MACRO_GAP        = 4.0
export PLACE_PINS_ARGS  = -exclude left:* -exclude top:* -exclude bottom:*
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Hold is repaired with 10 ps in hand for the change from the estimate
# before routing to the extracted layout
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
