# ============================================================================
# config.mk
# Flow settings of the laid-out job dispatcher
# ============================================================================

DISPATCH_LAYOUT := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
export DESIGN_NAME       = sau_dispatch
export SDC_FILE          = $(DISPATCH_LAYOUT)sau_dispatch.sdc

# ============================================================================
# Floorplan and placement
# ============================================================================
# The block has no macros. Most of its cells are job-word and queue flops
# with short fan-in, so the core is filled to half.
export CORE_UTILIZATION  = 50
export PLACE_DENSITY     = 0.62

# ============================================================================
# Timing repair
# ============================================================================
# Hold is repaired to 20 ps above zero, so the fast corner keeps a margin
# once detailed routing has changed the wire loads.
export HOLD_SLACK_MARGIN = 20

include $(DISPATCH_LAYOUT)../layout/asap7.mk
