# ============================================================================
# fab.mk
# Fabric top-level test runs
# ============================================================================

ifndef SIM_RUN
include tools/tools.mk
endif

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

# A run passes with exit status zero, its own result line with no failure
# and no error message. A run listed as known failing is reported and does
# not fail the target, whatever its outcome.
define FAB_RUN_ALL
	@mkdir -p $(2)
	@passed=0; failed=0; known=0; \
	while read -r name seed args; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  log=$(2)/$$name.$$seed.log; \
	  timeout $(FAB_TIMEOUT) $(1) < /dev/null > $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed$$' $$log && \
	     ! grep -Eq '%Error|^ERROR' $$log; then ok=1; else ok=0; fi; \
	  reason=$$(awk -v n="$$name" -v s="$$seed" '$$1 == n && $$2 == s { $$1 = ""; $$2 = ""; sub(/^ +/, ""); print; exit }' $(FAB_KNOWN)); \
	  if [ -n "$$reason" ]; then \
	    known=$$((known + 1)); \
	    if [ $$ok -eq 1 ]; then echo "known failing now passes: $$name $$seed"; \
	    else echo "known failing $$name $$seed ($$reason)"; fi; \
	  elif [ $$ok -eq 1 ]; then \
	    passed=$$((passed + 1)); echo "pass $$name $$seed"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$name $$seed (exit $$status, $$log)"; \
	  fi; \
	done < $(FAB_TESTS); \
	echo "$$known known failing runs"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
endef

.PHONY: test-fab test-fab-vl

# ============================================================================
# Simulator of record
# ============================================================================
test-fab:
	$(call FAB_RUN_ALL,$(SIM_RUN) -f $(FAB_FILES) --top tb_fabric --seed $$seed +TEST=$$name +SEED=$$seed $$args,$(FAB_SIM_DIR))

# ============================================================================
# Verilator
# ============================================================================
$(FAB_VL_BIN): $(FAB_FILES) $(wildcard rtl/*.sv rtl/*.f rtl/asap7/*.sv) \
               dv/tb/sau_fab_model_pkg.sv dv/tb/sau_fab_env_pkg.sv dv/tb/tb_fabric.sv
	@mkdir -p $(FAB_VL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_fabric \
	  -f $(FAB_FILES) -Mdir $(FAB_VL_DIR)/obj -o vtb -j $(FAB_JOBS) \
	  > $(FAB_VL_DIR)/build.log 2>&1 || { tail -n 20 $(FAB_VL_DIR)/build.log; exit 1; }

test-fab-vl: $(FAB_VL_BIN)
	$(call FAB_RUN_ALL,$(FAB_VL_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed +verilator+error+limit+1000000 $$args,$(FAB_VL_DIR))
