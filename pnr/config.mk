# =============================================================================
# config.mk : layout of one unit on ASAP7
# =============================================================================

# PNR_UNIT names the unit (csr, dma, ...) and PNR_TOP its top module, whose
# synthesized netlist is given as SYNTH_NETLIST_FILES. Every unit shares these
# settings and the constraints beside them.
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(PNR_UNIT)
export DESIGN_NAME     = $(PNR_TOP)
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(abspath $(PNR_DIR)../syn/primrose_pka.sdc)

# =============================================================================
# Macros
# =============================================================================

# Operand memory and key store
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The array's half engine keeps its grid and its wires to M5 and brings its
# supply out on M5, so that the front end's grid crosses it on M6.
ifeq ($(PNR_UNIT),mont_half)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# The array's front end places its two half engines as blocks at the left and
# right of its core, facing a channel between them (front_macros.tcl). The
# core is two halves wide plus a channel of 114 um, and a half high plus a
# strip of 30 um. PNR_BLOCK_DIR holds the results of the half's own layout:
# its abstract, a timing model for each corner and its GDS.
ifeq ($(PNR_UNIT),mont_front)
export PDN_TCL             = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export ADDITIONAL_LEFS    += $(PNR_BLOCK_DIR)/pri_mont_half.lef
export ADDITIONAL_GDS      = $(PNR_BLOCK_DIR)/6_final.gds
BLOCK_WC_LIBS              = $(PNR_BLOCK_DIR)/pri_mont_half_WC.lib
BLOCK_BC_LIBS              = $(PNR_BLOCK_DIR)/pri_mont_half_BC.lib
export DIE_AREA            = 0 0 822 386
export CORE_AREA           = 2 2 820 384
export MACRO_PLACEMENT_TCL = $(PNR_DIR)front_macros.tcl
export PLACE_DENSITY       = 0.50
export IO_CONSTRAINTS      = $(PNR_DIR)front_pins.tcl
endif

# =============================================================================
# Corners
# =============================================================================

# Setup closes at the slow corner and hold at the fast one. Both corners are
# timed for both checks at sign-off.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BLOCK_BC_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

# The array's front end has a core of fixed size instead
ifneq ($(PNR_UNIT),mont_front)
export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
endif
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The smaller units have more ports than a die of their area has pin
# positions, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired at the fast corner with a margin for the difference
# between the estimated and the extracted wires. The core leaves room for the
# hold buffers.
export HOLD_SLACK_MARGIN  = 10

# Setup is repaired to a margin of 40 ps in the array's front end, whose
# store read runs from alu_read_i to alu_row_o within the cycle and came out
# of repair with no margin left for the extracted wires
ifeq ($(PNR_UNIT),mont_front)
export SETUP_SLACK_MARGIN = 40
else
export SETUP_SLACK_MARGIN = 0
endif

# =============================================================================
# Hooks
# =============================================================================

export PRE_CTS_TCL           = $(PNR_DIR)time_reset.tcl
export POST_CTS_TCL          = $(PNR_DIR)cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)figures.tcl
