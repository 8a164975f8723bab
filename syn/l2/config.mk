# ============================================================================
# config.mk
# Flow settings of the laid-out shared L2
# ============================================================================

L2_LAYOUT := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
export DESIGN_NAME       = sau_l2
export SDC_FILE          = $(L2_LAYOUT)sau_l2.sdc

# ============================================================================
# Macros
# ============================================================================
# Per bank four data macros, one tag macro and two sharer register files
L2_MACROS                = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64

export ADDITIONAL_LEFS   = $(foreach macro,$(L2_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(L2_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no layout of their own in the platform
export GDS_ALLOW_EMPTY   = fake.*

export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(L2_LAYOUT)macro_banks.tcl

# ============================================================================
# Floorplan and placement
# ============================================================================
# Settings of the full-size cluster, whose macros also stand in columns at
# the right edge
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.56
export PLACE_PINS_ARGS   = -exclude right:*

# ============================================================================
# Timing repair
# ============================================================================
export HOLD_SLACK_MARGIN = 20
export SLEW_MARGIN       = 20
export CAP_MARGIN        = 20

include $(L2_LAYOUT)../layout/asap7.mk
