# ============================================================================
# config_full.mk
# Flow settings of the full-size cluster block
# ============================================================================

include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))config.mk

export DESIGN_NAME       = sau_cluster
export SDC_FILE          = $(CLUSTER_LAYOUT)sau_cluster.sdc

# ============================================================================
# Floorplan and placement
# ============================================================================
# The core and the placement density leave room for the hold buffers of the
# larger margin below.
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.56

# Pins are kept off the right edge, where the macro array stands. Every input
# needs some 300 ps of hold buffers against the clock tree's latency, and
# with the pins beside the macros those chains crowded the macro channels.
export PLACE_PINS_ARGS   = -exclude right:*

# ============================================================================
# Timing repair
# ============================================================================
# Hold is repaired to 20 ps above zero, because detailed routing took 11 ps
# from a macro write-address path that repair had left at 10 ps.
export HOLD_SLACK_MARGIN = 20

# Slew and capacitance are repaired with a margin, so routing detours stay
# under the platform's limits.
export SLEW_MARGIN       = 20
export CAP_MARGIN        = 20
