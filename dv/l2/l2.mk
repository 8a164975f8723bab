# ============================================================================
# l2.mk
# Shared L2 top-level test runs
# ============================================================================

BUILD        ?= build
VERILATOR    ?= verilator
L2_TESTS     := dv/tests/l2_tests.list
L2_KNOWN     := dv/tests/l2_known_failing.list
L2_FILES     := dv/l2/files.f
L2_SIM_DIR   := $(BUILD)/l2
L2_VL_DIR    := $(BUILD)/l2-vl
L2_VL_BIN    := $(L2_VL_DIR)/obj/vtb
L2_TIMEOUT   ?= 600
L2_JOBS      ?= $(shell nproc)

# Runs are judged as the cluster runs are (RUN_LIST of dv.mk)
L2_RUN_ALL = $(call RUN_LIST,$(1),$(2),$(L2_TESTS),$(L2_KNOWN),$(L2_TIMEOUT),$(3))

.PHONY: test-l2 test-l2-vl

# ============================================================================
# Simulator of record
# ============================================================================
# The design's registers start from random values of the run's seed.
test-l2:
	$(call L2_RUN_ALL,$(SIM_RUN) -f $(L2_FILES) --top tb_l2 --seed $$seed \
	  $(call SIM_RANDOM_START,$$seed,sau_l2) +TEST=$$name +SEED=$$seed $$args,$(L2_SIM_DIR))

# ============================================================================
# Verilator
# ============================================================================
$(L2_VL_BIN): $(L2_FILES) $(COVER_CONFIG) $(wildcard rtl/sau_l2*.sv rtl/sau_l2.f rtl/sau_ram*.sv rtl/asap7/*.sv) \
              $(wildcard dv/l2/*.sv dv/l2/*.svh)
	@mkdir -p $(L2_VL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_COVER) $(VL_OPT) --top-module tb_l2 \
	  -f $(L2_FILES) -Mdir $(L2_VL_DIR)/obj -o vtb -j $(L2_JOBS) \
	  > $(L2_VL_DIR)/build.log 2>&1 || { tail -n 20 $(L2_VL_DIR)/build.log; exit 1; }

test-l2-vl: $(L2_VL_BIN)
	$(call L2_RUN_ALL,$(L2_VL_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed $(VL_RANDOM) \
	  +verilator+coverage+file+$$data +verilator+error+limit+1000000 $$args,$(L2_VL_DIR),$(L2_VL_DIR)/cov)
