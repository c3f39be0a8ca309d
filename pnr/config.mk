# =============================================================================
# config.mk : layout settings of the three layout blocks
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
# The region is also the block that the core column places 384 times, so it
# keeps to M2-M5 with the block grid and its pins, which leaves M6 and above
# over it to the column.
ifeq ($(DESIGN_NICKNAME),region)
export DESIGN_NAME       = lroc_region
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.65
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# The periphery netlist holds the two core columns as empty modules, whose
# pins become block ports once the design is read. The two luminosity banks
# are the platform's 2048x39 RAM macro (20.3 x 166.6 um each), which has no
# layout of its own, so the GDS leaves it empty. The utilization counts the
# macros, so the die grows for them.
ifeq ($(DESIGN_NICKNAME),periphery)
export DESIGN_NAME       = lroc_top
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export POST_SYNTH_TCL    = $(LAYOUT_DIR)column_ports.tcl
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
endif

# The core column is its base logic around 384 copies of the routed region,
# which come in as one macro (abstract LEF and a timing model per corner)
# written from the region block. REGION_DIR points at that block's results.
# The core gives the array of region_array.tcl a pitch of 29 um, which leaves
# 6 um channels between the 23 um regions. The pixel ports are placed over
# their regions after the macros (pixel_pins.tcl). With every port on the die
# edges the pixel nets crossed the array, and global routing overflowed by
# 117%. The other ports and the clock go to the middle 100 um of the bottom
# edge, which faces the periphery. Spread over the whole edge, they pulled the
# base logic apart, and the control word missed its 500 ps by 134 ps before the
# clock tree.
ifeq ($(DESIGN_NICKNAME),ccol)
export DESIGN_NAME          = lroc_ccol
export PDN_TCL              = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export ADDITIONAL_LEFS      = $(REGION_DIR)/lroc_region.lef
export ADDITIONAL_GDS       = $(REGION_DIR)/6_final.gds
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(REGION_DIR)/lroc_region_WC.lib
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(REGION_DIR)/lroc_region_BC.lib
export MACRO_PLACEMENT_TCL  = $(LAYOUT_DIR)region_array.tcl
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)pixel_pins.tcl
export PLACE_PINS_ARGS      = -exclude left:* -exclude right:* -exclude top:* \
                              -exclude bottom:0-185 -exclude bottom:285-470
export MACRO_PLACE_HALO     = 2 2
export MAX_ROUTING_LAYER    = M7
export PLACE_DENSITY        = 0.60
export DIE_AREA             = 0 0 470 702
export CORE_AREA            = 3 3 467 699
# The repair on global routes took over 20 minutes here and more memory than
# the shared machine had, and placement has already buffered the long nets,
# so the column goes from global to detailed routing without it.
export SKIP_INCREMENTAL_REPAIR = 1
endif

# -----------------------------------------------------------------------------
# Timing repair and checks
# -----------------------------------------------------------------------------
# Reset ports are timed from clock tree synthesis on, once their nets are
# buffered.
export HOLD_SLACK_MARGIN   = 20
export PRE_CTS_TCL         = $(LAYOUT_DIR)reset_delays.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)checks.tcl
