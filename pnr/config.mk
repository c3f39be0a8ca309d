# =============================================================================
# config.mk : layout settings of the region and periphery blocks
# =============================================================================

# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
# DESIGN_NICKNAME selects the block: region, periphery or ccol.
LAYOUT_DIR           := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM       = asap7
export DESIGN_NICKNAME ?= region
export SDC_FILE       = $(LAYOUT_DIR)lroc_layout.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER         = WC
export CORNERS        = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
ifeq ($(DESIGN_NICKNAME),region)
export DESIGN_NAME       = lroc_region
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
endif

# The periphery netlist holds the two core columns as empty modules, whose
# pins become block ports once the design is read.
ifeq ($(DESIGN_NICKNAME),periphery)
export DESIGN_NAME       = lroc_top
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export POST_SYNTH_TCL    = $(LAYOUT_DIR)column_ports.tcl
endif

# The core column's 10,752 pixel-facing ports fill about a third of the M4 and
# M5 tracks at the edges of this die.
ifeq ($(DESIGN_NICKNAME),ccol)
export DESIGN_NAME       = lroc_ccol
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
endif

# -----------------------------------------------------------------------------
# Timing repair and checks
# -----------------------------------------------------------------------------
# Reset ports are timed from clock tree synthesis on, once their nets are
# buffered.
export HOLD_SLACK_MARGIN   = 20
export PRE_CTS_TCL         = $(LAYOUT_DIR)reset_delays.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)checks.tcl
