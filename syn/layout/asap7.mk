# ============================================================================
# asap7.mk
# Flow settings shared by every laid-out top
# ============================================================================

LAYOUT_SCRIPTS := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM          = asap7
export DESIGN_NICKNAME   = $(DESIGN_NAME)

# ============================================================================
# Corners
# ============================================================================
# The macro library has a single corner, so both corners read it.
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2

# ============================================================================
# Constraints
# ============================================================================
# The constraints give the clock tree's insertion delay to the layout only
export LAYOUT_CLOCK_LATENCY = 1

# ============================================================================
# Hooks
# ============================================================================
# The block reset is timed from clock tree synthesis on, and the tree's
# insertion delay is reported once it is built.
export PRE_CTS_TCL           = $(LAYOUT_SCRIPTS)reset_timing.tcl
export POST_CTS_TCL          = $(LAYOUT_SCRIPTS)clock_insertion.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_SCRIPTS)signoff_report.tcl
