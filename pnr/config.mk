# ============================================================================
# config.mk : stock flow settings for ASAP7 layouts
# ============================================================================

# PNR_TOP, PNR_NETLIST and PNR_SDC come from pnr/pnr.mk, so one file serves
# the whole block and each unit.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(PNR_TOP)
export DESIGN_NICKNAME      = $(PNR_TOP)
export SYNTH_NETLIST_FILES  = $(PNR_NETLIST)
export SDC_FILE             = $(PNR_SDC)

# ----------------------------------------------------------------------------
# Register file macros
# ----------------------------------------------------------------------------
PNR_MACROS                  = fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS      = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*

# The halo was widened to 6 um against violations at the pins of the 128x64
# register files, which the RAM wrapper no longer uses. Its tiling choice
# counts this halo, so the two must change together.
export MACRO_PLACE_HALO     = 6 6

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macros have one Liberty view, which both corners use.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Units have up to tens of thousands of port bits, so the die is sized in
# pnr/pnr.mk for one pin on every track of the pin layers and given here as
# DIE_AREA and CORE_AREA, not by utilization. The die is then mostly empty,
# and a low density keeps the multiplier arrays of fdb_xfm routable (at 0.55
# they left 6,000 violations in one corner).
export PLACE_DENSITY        ?= 0.35
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 5 ps above met, because routing can lengthen the clock
# of a register file more than the data path repaired on estimates (1.4 ps at
# a write data pin of fdb_ctrl at BC). Sign-off still times hold against zero.
export HOLD_SLACK_MARGIN    = 5

# Unit inputs count their minimum delay from the register clock pin of least
# latency once the tree is built, which the hook finds before each repair.
export PRE_CTS_TCL          = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
