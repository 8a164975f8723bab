# ============================================================================
# config.mk
# Flow settings of the cluster block at the layout size
# ============================================================================

CLUSTER_LAYOUT := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
export DESIGN_NAME     = sau_cluster_layout
export SDC_FILE        = $(CLUSTER_LAYOUT)sau_cluster_layout.sdc

# ============================================================================
# Register-file macros
# ============================================================================
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macros have no layout of their own in the platform
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(CLUSTER_LAYOUT)macro_array.tcl

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION  = 45
export PLACE_DENSITY     = 0.60

# ============================================================================
# Timing repair
# ============================================================================
# Hold is repaired to 10 ps above zero, so the fast corner keeps a margin
# once routing has changed the wire loads.
export HOLD_SLACK_MARGIN = 10

include $(CLUSTER_LAYOUT)asap7.mk
