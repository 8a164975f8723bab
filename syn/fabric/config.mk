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
# than their cell area suggests. At 40 % setup repair filled the core to
# 52 % and global routing asked for up to 152 % of the tracks over nearly
# the whole die, so the core is filled to a fifth and the density spreads
# the cells over most of it.
export CORE_UTILIZATION  = 20
export PLACE_DENSITY     = 0.28

# ============================================================================
# Timing repair
# ============================================================================
export HOLD_SLACK_MARGIN = 20
export SLEW_MARGIN       = 20
export CAP_MARGIN        = 20

# ============================================================================
# Port timing
# ============================================================================
# Each corner's ports are timed from that corner's own clock tree, so an
# output's setup at WC is captured at the WC insertion.
export LAYOUT_CORNER_LATENCY = 1

include $(FABRIC_LAYOUT)../layout/asap7.mk
