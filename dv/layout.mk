# ============================================================================
# layout.mk
# Cluster test runs at the layout size
# ============================================================================

BUILD          ?= build
VERILATOR      ?= verilator
LAYOUT_TESTS   := dv/tests/layout_tests.list
LAYOUT_KNOWN   := dv/tests/layout_known_failing.list
LAYOUT_DEFINES := +define+SAU_TB_CFG=SauLayoutCfg
LAYOUT_SIM_DIR := $(BUILD)/layouttb
LAYOUT_VL_DIR  := $(BUILD)/layoutvl
LAYOUT_VL_BIN  := $(LAYOUT_VL_DIR)/obj/vtb
LAYOUT_TIMEOUT ?= 600
LAYOUT_JOBS    ?= $(shell nproc)

# Runs are judged as the cluster runs are (RUN_LIST of dv.mk)
LAYOUT_RUN_ALL = $(call RUN_LIST,$(1),$(2),$(LAYOUT_TESTS),$(LAYOUT_KNOWN),$(LAYOUT_TIMEOUT))

.PHONY: test-layout test-layout-vl

# ============================================================================
# Simulator of record
# ============================================================================
test-layout:
	$(call LAYOUT_RUN_ALL,$(call SIM_CMD,dv/tb/files.f,tb_cluster,$$seed,$(LAYOUT_DEFINES) +TEST=$$name +SEED=$$seed $$args),$(LAYOUT_SIM_DIR))

# ============================================================================
# Verilator
# ============================================================================
# At this size the lock-invariant checker builds in reasonable time, so it
# stays in.
$(LAYOUT_VL_BIN): dv/tb/files.f $(wildcard rtl/*.sv rtl/*.f rtl/asap7/*.sv dv/tb/*.sv dv/tb/*.svh dv/formal/*.sv)
	@mkdir -p $(LAYOUT_VL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique $(VL_OPT) --top-module tb_cluster $(LAYOUT_DEFINES) \
	  -f dv/tb/files.f -Mdir $(LAYOUT_VL_DIR)/obj -o vtb -j $(LAYOUT_JOBS) \
	  > $(LAYOUT_VL_DIR)/build.log 2>&1 || { tail -n 20 $(LAYOUT_VL_DIR)/build.log; exit 1; }

test-layout-vl: $(LAYOUT_VL_BIN)
	$(call LAYOUT_RUN_ALL,$(LAYOUT_VL_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed $(VL_RANDOM) +verilator+error+limit+1000000 $$args,$(LAYOUT_VL_DIR))
