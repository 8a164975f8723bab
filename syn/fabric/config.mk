# ============================================================================
# config.mk
# Flow settings of the laid-out fabric interface
# ============================================================================

FABRIC_LAYOUT := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
export DESIGN_NAME       = sau_fabric_if
export SDC_FILE          = $(FABRIC_LAYOUT)sau_fabric_if.sdc

# ============================================================================
# Floorplan and placement
# ============================================================================
# The table reads are wide selects of 64 entries, which need more routing
# than their cell area suggests.
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.56

# ============================================================================
# Timing repair
# ============================================================================
export HOLD_SLACK_MARGIN = 20
export SLEW_MARGIN       = 20
export CAP_MARGIN        = 20

include $(FABRIC_LAYOUT)../layout/asap7.mk
