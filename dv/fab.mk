# ============================================================================
# fab.mk
# Fabric top-level test runs
# ============================================================================

BUILD        ?= build
VERILATOR    ?= verilator
FAB_TESTS    := dv/tests/fab_tests.list
FAB_KNOWN    := dv/tests/fab_known_failing.list
FAB_FILES    := dv/tb/fab_files.f
FAB_SIM_DIR  := $(BUILD)/fabtb
FAB_VL_DIR   := $(BUILD)/fabvl
FAB_VL_BIN   := $(FAB_VL_DIR)/obj/vtb
FAB_TIMEOUT  ?= 1200
FAB_JOBS     ?= $(shell nproc)

# Runs are judged as the cluster runs are (RUN_LIST of dv.mk)
FAB_RUN_ALL = $(call RUN_LIST,$(1),$(2),$(FAB_TESTS),$(FAB_KNOWN),$(FAB_TIMEOUT),$(3))

.PHONY: test-fab test-fab-vl

# ============================================================================
# Simulator of record
# ============================================================================
test-fab:
	$(call FAB_RUN_ALL,$(SIM_RUN) -f $(FAB_FILES) --top tb_fabric --seed $$seed +TEST=$$name +SEED=$$seed $$args,$(FAB_SIM_DIR))

# ============================================================================
# Verilator
# ============================================================================
$(FAB_VL_BIN): $(FAB_FILES) $(COVER_CONFIG) $(wildcard rtl/*.sv rtl/*.f rtl/asap7/*.sv) \
               dv/tb/sau_tb_types_pkg.sv dv/tb/sau_ref_model_pkg.sv dv/tb/sau_fab_env_pkg.sv \
               dv/tb/tb_fabric.sv $(wildcard dv/tb/*.svh)
	@mkdir -p $(FAB_VL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_COVER) $(VL_OPT) --top-module tb_fabric \
	  -f $(FAB_FILES) -Mdir $(FAB_VL_DIR)/obj -o vtb -j $(FAB_JOBS) \
	  > $(FAB_VL_DIR)/build.log 2>&1 || { tail -n 20 $(FAB_VL_DIR)/build.log; exit 1; }

test-fab-vl: $(FAB_VL_BIN)
	$(call FAB_RUN_ALL,$(FAB_VL_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed $(VL_RANDOM) \
	  +verilator+coverage+file+$$data +verilator+error+limit+1000000 $$args,$(FAB_VL_DIR),$(FAB_VL_DIR)/cov)
