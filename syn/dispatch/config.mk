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
# Hold is repaired to 60 ps above zero. The outputs' hold at BC is checked
# against the virtual clock's WC insertion, and detailed routing took up to
# 42 ps from output paths that repair had left at 20 ps, mostly because the
# routed clock tree at BC is faster than its global route estimate.
export HOLD_SLACK_MARGIN = 60

include $(DISPATCH_LAYOUT)../layout/asap7.mk
