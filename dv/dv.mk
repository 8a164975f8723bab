# ============================================================================
# dv.mk
# Cluster top-level test runs
# ============================================================================

TOP_TESTS    := dv/tests/tests.list
TOP_KNOWN    := dv/tests/known_failing.list
TOP_FILES    := dv/tb/files.f
TOP_SIM_DIR  := $(BUILD)/tb
TOP_VL_DIR   := $(BUILD)/vl
TOP_VL_BIN   := $(TOP_VL_DIR)/tb_cluster/vtb
TOP_TIMEOUT  ?= 900
TOP_JOBS     ?= $(shell nproc)
VERILATOR    ?= verilator

# Every run must exit cleanly, print its own result line and report no error.
# Assertions in the design count too, because Verilator keeps running after
# them once the error limit is raised. A run of the known-failing list that
# fails is reported and expected; one that passes is reported as a notice.
# A run of a coverage build writes its own data file, named in the run
# command by $$data. The file is kept only for a passing run of the run list.
# Up to RUN_JOBS runs of one list go at once, and the results are printed in
# list order once all have ended.
# $(1) run command, $(2) log folder, $(3) run list, $(4) known-failing list,
# $(5) time-out in seconds, $(6) coverage data folder (none for the simulator
# of record)
RUN_JOBS ?= 3

define RUN_LIST
	@mkdir -p $(2) $(or $(6),$(2))
	@run_one() { \
	  log=$(2)/$$name.$$seed.log; \
	  data=$(if $(6),$(6)/$$name.$$seed.dat,/dev/null); \
	  [ "$$data" = /dev/null ] || rm -f $$data; \
	  rm -f $$log.result; \
	  timeout $(5) $(1) < /dev/null > $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed$$' $$log && \
	     ! grep -Eq '%Error|^ERROR' $$log; then echo pass > $$log.result; \
	  else echo "fail $$status" > $$log.result; fi; \
	}; \
	start_one() { \
	  run_one & \
	  while [ $$(jobs -rp | wc -l) -ge $(RUN_JOBS) ]; do wait -n; done; \
	}; \
	while read -r name seed args; do \
	  case "$$name" in ''|'#'*) continue ;; esac; start_one; \
	done < $(3); \
	while read -r name seed reason; do \
	  case "$$name" in ''|'#'*) continue ;; esac; args=; start_one; \
	done < $(4); \
	wait; \
	passed=0; failed=0; known=0; mended=0; \
	result_of() { \
	  log=$(2)/$$name.$$seed.log; \
	  data=$(if $(6),$(6)/$$name.$$seed.dat,/dev/null); \
	  result=$$(cat $$log.result 2>/dev/null || echo "fail missing"); \
	}; \
	drop_data() { [ "$$data" = /dev/null ] || rm -f $$data; }; \
	while read -r name seed args; do \
	  case "$$name" in ''|'#'*) continue ;; esac; result_of; \
	  if [ "$$result" = pass ]; then \
	    passed=$$((passed + 1)); echo "pass $$name $$seed"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$name $$seed (exit $${result#fail }, $$log)"; drop_data; \
	  fi; \
	done < $(3); \
	while read -r name seed reason; do \
	  case "$$name" in ''|'#'*) continue ;; esac; result_of; \
	  if [ "$$result" = pass ]; then \
	    mended=$$((mended + 1)); echo "notice: known failure $$name $$seed now passes"; \
	  else \
	    known=$$((known + 1)); echo "known $$name $$seed: $$reason ($$log)"; \
	  fi; \
	  drop_data; \
	done < $(4); \
	echo "$$known known failures seen, $$mended known failures passing"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
endef

TOP_RUN_ALL = $(call RUN_LIST,$(1),$(2),$(TOP_TESTS),$(TOP_KNOWN),$(TOP_TIMEOUT),$(3))

.PHONY: test-top test-top-vl

# ============================================================================
# Simulator of record
# ============================================================================
test-top:
	$(call TOP_RUN_ALL,$(SIM_RUN) -f $(TOP_FILES) --top tb_cluster --seed $$seed +TEST=$$name +SEED=$$seed $$args,$(TOP_SIM_DIR))

# ============================================================================
# Verilator
# ============================================================================
# The lock-invariant checker runs in the simulator of record only: bound
# into four full-size lock banks it turns into C++ functions that Verilator's
# build does not compile in reasonable time.
TOP_VL_FILES := $(TOP_VL_DIR)/files.f

$(TOP_VL_FILES): $(TOP_FILES)
	@mkdir -p $(TOP_VL_DIR)
	grep -v '^dv/formal/' $(TOP_FILES) > $@

$(TOP_VL_BIN): $(TOP_VL_FILES) $(COVER_CONFIG) $(wildcard rtl/*.sv rtl/*.f rtl/asap7/*.sv dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(TOP_VL_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal $(VL_COVER) $(VL_OPT) --top-module tb_cluster \
	  -f $(TOP_VL_FILES) -Mdir $(TOP_VL_DIR)/tb_cluster -o vtb -j $(TOP_JOBS) \
	  > $(TOP_VL_DIR)/build.log 2>&1 || { tail -n 20 $(TOP_VL_DIR)/build.log; exit 1; }

test-top-vl: $(TOP_VL_BIN)
	$(call TOP_RUN_ALL,$(TOP_VL_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed $(VL_RANDOM) \
	  +verilator+coverage+file+$$data +verilator+error+limit+1000000 $$args,$(TOP_VL_DIR),$(TOP_VL_DIR)/cov)
