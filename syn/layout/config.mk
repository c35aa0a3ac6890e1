# ============================================================================
# config.mk : layout settings of one unit of the layout build
# ============================================================================

# The caller names the unit (LAYOUT_UNIT, LAYOUT_TOP), its gate netlist and
# the constraints file
export PLATFORM               = asap7
export DESIGN_NAME            = $(LAYOUT_TOP)
export DESIGN_NICKNAME        = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES    = $(LAYOUT_NETLIST)
export SDC_FILE               = $(LAYOUT_SDC)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# The fake register file has Liberty and LEF views only, so its GDS cell is
# left empty
export ADDITIONAL_LEFS        = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS        = $(LIB_DIR)/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY        = fake(ram|regfile).*
export MACRO_PLACE_HALO       = 5 5

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION       = 45
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY          = 0.60
export HOLD_SLACK_MARGIN      = 10

# ----------------------------------------------------------------------------
# Pins
# ----------------------------------------------------------------------------
# A unit has far more ports than its area would give perimeter for, so pins
# take every track on two layers each way
export IO_PLACER_H            = M4 M6
export IO_PLACER_V            = M5 M7
export PLACE_PINS_ARGS        = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export PRE_CTS_TCL            = $(dir $(DESIGN_CONFIG))reset_timing.tcl
export POST_FINAL_REPORT_TCL  = $(dir $(DESIGN_CONFIG))signoff.tcl
