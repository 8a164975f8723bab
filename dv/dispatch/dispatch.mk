# ============================================================================
# dispatch.mk
# Job dispatcher top-level test runs
# ============================================================================

BUILD        ?= build
VERILATOR    ?= verilator
DSP_TESTS    := dv/tests/dispatch_tests.list
DSP_KNOWN    := dv/tests/dispatch_known_failing.list
DSP_FILES    := dv/dispatch/files.f
DSP_SIM_DIR  := $(BUILD)/dispatch
DSP_VL_DIR   := $(BUILD)/dispatch-vl
DSP_VL_BIN   := $(DSP_VL_DIR)/obj/vtb
DSP_TIMEOUT  ?= 300
DSP_JOBS     ?= $(shell nproc)

# Runs are judged as the cluster runs are (RUN_LIST of dv.mk)
DSP_RUN_ALL = $(call RUN_LIST,$(1),$(2),$(DSP_TESTS),$(DSP_KNOWN),$(DSP_TIMEOUT),$(3))

.PHONY: test-dispatch test-dispatch-vl

# ============================================================================
# Simulator of record
# ============================================================================
# The design's registers start from random values of the run's seed, with
# the option that the tool include gives for it.
test-dispatch:
	$(call DSP_RUN_ALL,$(SIM_RUN) -f $(DSP_FILES) --top tb_dispatch --seed $$seed \
	  $(call SIM_RANDOM_START,$$seed,sau_dispatch) +TEST=$$name +SEED=$$seed $$args,$(DSP_SIM_DIR))

# ============================================================================
# Verilator
# ============================================================================
$(DSP_VL_BIN): $(DSP_FILES) $(COVER_CONFIG) $(wildcard rtl/sau_dispatch*.sv rtl/sau_dispatch.f) \
               $(wildcard dv/dispatch/*.sv dv/dispatch/*.svh)
	@mkdir -p $(DSP_VL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_COVER) $(VL_OPT) --top-module tb_dispatch \
	  -f $(DSP_FILES) -Mdir $(DSP_VL_DIR)/obj -o vtb -j $(DSP_JOBS) \
	  > $(DSP_VL_DIR)/build.log 2>&1 || { tail -n 20 $(DSP_VL_DIR)/build.log; exit 1; }

test-dispatch-vl: $(DSP_VL_BIN)
	$(call DSP_RUN_ALL,$(DSP_VL_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed $(VL_RANDOM) \
	  +verilator+coverage+file+$$data +verilator+error+limit+1000000 $$args,$(DSP_VL_DIR),$(DSP_VL_DIR)/cov)
