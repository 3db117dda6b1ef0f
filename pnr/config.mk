# ----------------------------------------------------------------------------
# config.mk : layout flow settings for one unit on ASAP7
# ----------------------------------------------------------------------------

# The unit comes from the make line: DESIGN_NAME, SYNTH_NETLIST_FILES (the
# netlist of synthesis, taken as it is), MACROS (the memory macros that the
# netlist holds, by module name) and CELL_AREA (its area in um2).

# ============================================================================
# Design
# ============================================================================

export PLATFORM    = asap7
export PNR_DIR    := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME is not given)
endif
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES is not given)
endif

export DESIGN_NAME
export SYNTH_NETLIST_FILES
export SDC_FILE    = $(PNR_DIR)hrs_unit.sdc

# ============================================================================
# Corners
# ============================================================================

# Setup is signed off at WC (SS, 0.63 V, 100 C) and hold at BC (FF, 0.77 V,
# 25 C), both on the regular-Vt cells that synthesis used. The macro models
# have one corner, which is read at both.
export CORNER      = WC
export CORNERS     = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================

MACROS ?=
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The memory macros have abstracts only, so the final GDS holds them as empty
# cells. The platform allows that for fakeram alone, and the register files
# are added.
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The core is sized for 40% utilization, unless the unit has more port bits
# than the die edge holds. Pins are kept 4 tracks apart, which leaves about 5
# slots per um of edge on the two pin layers, and the die is then widened to
# 4 port bits per um, with the utilization lowered to match. CELL_AREA (um2)
# is the area of the netlist. At the default of 2 tracks, hrs_mitigate (3,779
# port bits) had its pins packed along one edge, and the router left 468
# spacing faults and shorts on M5 beside them.
MOST_UTILIZATION = 40
PINS_PER_UM      = 4

# A core narrower than one pitch of the M5 and M6 supply straps (5.4 um)
# gets no straps, and the power grid stops (PDN-0185, on hrs_reset_sync with
# a core of 1 um). The core side is therefore at least 6 um.
LEAST_CORE_SIDE  = 6

export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

PORT_BITS := $(shell awk '$$1 ~ /^(input|output|inout)$$/ { \
    width = 1; \
    if ($$2 ~ /^\[/) { split(substr($$2, 2), range, /[:\]]/); \
      width = range[1] - range[2]; if (width < 0) width = -width; width++ } \
    bits += width * split($$0, names, ",") } \
    END { print bits + 0 }' $(SYNTH_NETLIST_FILES))

ifneq ($(strip $(CELL_AREA)),)
  export CORE_UTILIZATION := $(shell awk -v bits=$(PORT_BITS) -v area=$(CELL_AREA) \
      -v margin=$(CORE_MARGIN) -v most=$(MOST_UTILIZATION) -v per_um=$(PINS_PER_UM) \
      -v least=$(LEAST_CORE_SIDE) \
      'BEGIN { side = bits / per_um / 4 - 2 * margin; \
        utilization = side > 0 ? 100 * area / (side * side) : most; \
        if (utilization > most) utilization = most; \
        if (utilization > 100 * area / (least * least)) utilization = 100 * area / (least * least); \
        printf "%.2f", utilization }')
else
  export CORE_UTILIZATION ?= $(MOST_UTILIZATION)
endif

# A macro whose pin column an M5 track crosses is nudged after placement so
# that the column lies between two tracks (macro_grid.tcl).
export POST_MACRO_PLACE_TCL = $(PNR_DIR)macro_grid.tcl

# Units of many small macros have them packed in columns by
# macro_columns.tcl, and the macro placer leaves them there. The halo is
# narrowed so that cells may enter the channels between the columns, where
# the pins are. The estimator's 144 basis RAM macros of 4 by 42 um, placed
# by the macro placer with halos of 10 um, left 12,947 um2 of rows for
# 11,885 um2 of cells (93 % utilization), and its global placement did not
# converge; in columns its cells fill 28 % of the rows.
MACRO_COLUMN_UNITS = hrs_corner_turn hrs_cell_buffer hrs_estimator

ifneq ($(filter $(DESIGN_NAME),$(MACRO_COLUMN_UNITS)),)
  export MACRO_PLACEMENT_TCL = $(PNR_DIR)macro_columns.tcl
  export MACRO_PLACE_HALO    = 2 2
endif

# ============================================================================
# Timing repair
# ============================================================================

# Hold is repaired to a margin above the hold uncertainty of the constraints,
# so that the small shifts of detailed routing leave it met at BC.
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0

# The write data of the chirp buffer's RAM macros, whose one Liberty corner
# asks 50 ps of hold at BC, lost about 22 ps of hold between repair and the
# extracted routing, and ended at -1.8 ps with the margin above. The unit is
# repaired to a wider margin, and so are the corner turn and the cell
# buffer, whose trials on the same path ended at 14.9 ps and 6.0 ps.
ifneq ($(filter $(DESIGN_NAME),hrs_chirp_buffer hrs_corner_turn hrs_cell_buffer),)
  export HOLD_SLACK_MARGIN = 50
endif
export TNS_END_PERCENT    = 100

# ============================================================================
# Routing
# ============================================================================

export MAX_REPAIR_ANTENNAS_ITER_DRT = 5

# ============================================================================
# Sign-off hook
# ============================================================================

export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
