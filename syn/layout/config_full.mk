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
# Hold is repaired to 60 ps above zero. The outputs' hold at BC is checked
# against the virtual clock's WC insertion, and detailed routing took up to
# 39 ps from output buffer chains that repair had left at 20 ps. The margin
# holds for every endpoint, which cost some 95,000 more hold buffers.
export HOLD_SLACK_MARGIN = 60

# Slew and capacitance are repaired with a margin, so routing detours stay
# under the platform's limits.
export SLEW_MARGIN       = 20
export CAP_MARGIN        = 20

# Timing is repaired once, after clock tree synthesis. The global routing
# estimate puts the clock tree 50 ps to 75 ps later at BC than the extracted
# layout, so repair after global routing took the hold buffers off the APB
# read data (prdata_o) for setup and left their hold at BC 28 ps short. Slew
# is then no longer repaired after the hold buffers go in, which left one of
# them on a macro write-data net 9 ps over the limit.
export SKIP_INCREMENTAL_REPAIR = 1
