# ============================================================================
# config_full.mk
# Flow settings of the full-size cluster block
# ============================================================================

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
export PLATFORM        = asap7
export DESIGN_NAME     = sau_cluster
export DESIGN_NICKNAME = sau_cluster

export SDC_FILE        = $(LAYOUT_DIR)sau_cluster_full.sdc

# ============================================================================
# Register-file macros
# ============================================================================
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macros have no layout of their own in the platform
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)macro_array.tcl

# ============================================================================
# Corners
# ============================================================================
# The macro library has a single corner, so both corners read it.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ============================================================================
# Timing repair
# ============================================================================
# Hold is repaired to 10 ps above zero, as at the layout size. A margin of
# 20 ps doubled the routing overflow after global routing with its extra
# hold buffers, and that run was stopped unfinished.
export HOLD_SLACK_MARGIN = 10

# The block reset is timed from clock tree synthesis on
export PRE_CTS_TCL       = $(LAYOUT_DIR)reset_timing.tcl

# ============================================================================
# Reports
# ============================================================================
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff_report.tcl
