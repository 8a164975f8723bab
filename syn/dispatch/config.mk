# ============================================================================
# config.mk
# Flow settings of the laid-out job dispatcher
# ============================================================================

DISPATCH_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
export PLATFORM        = asap7
export DESIGN_NAME     = sau_dispatch
export DESIGN_NICKNAME = sau_dispatch

export SDC_FILE        = $(DISPATCH_DIR)sau_dispatch.sdc

# ============================================================================
# Corners
# ============================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# ============================================================================
# Floorplan and placement
# ============================================================================
# The block has no macros. Most of its cells are job-word and queue flops
# with short fan-in, so the core is filled to half.
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.62

# ============================================================================
# Timing repair
# ============================================================================
# Hold is repaired to 20 ps above zero, so the fast corner keeps a margin
# once detailed routing has changed the wire loads.
export HOLD_SLACK_MARGIN = 20

# The block reset is timed from clock tree synthesis on
export PRE_CTS_TCL       = $(DISPATCH_DIR)reset_timing.tcl

# ============================================================================
# Reports
# ============================================================================
export POST_FINAL_REPORT_TCL = $(DISPATCH_DIR)signoff_report.tcl
