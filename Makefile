# ============================================================================
# Makefile
# Lint, test, elaboration and model checks
# ============================================================================

# Recipes use bash for its job control (wait -n)
SHELL := /bin/bash

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD        ?= build
VERILATOR    ?= verilator
SLANG        ?= slang
SIM_FILES    := rtl/asap7/fakeregfile_128x64.sv rtl/asap7/fakeregfile_64x64.sv rtl/asap7/fakeram7_256x256.sv \
                rtl/asap7/fakeram7_64x256.sv
UNITS        := mem_lane lock_bank drain ingress doorbell fairness resp fabric_if dispatch_queue ram l2_bank

# Every Verilator test build is a coverage build and starts from random
# register contents, as the simulator of record starts from X
COVER_CONFIG := dv/cover/exclusions.vlt
VL_COVER     := --coverage-line --coverage-user --x-assign unique --x-initial unique $(COVER_CONFIG)
VL_RANDOM    := +verilator+rand+reset+2

# The C++ of the test builds is compiled at low optimization. At the default
# level the largest generated files took 20 minutes to compile, and the runs
# are limited by the testbench rather than by the design's model.
VL_OPT       := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: all ci lint elab test test-unit test-unit-vl test-model model clean FORCE

all: lint test elab

# What CI runs: three chains of steps at once, sharing make's job slots,
# then each step's output in order and one closing line over the steps.
# Coverage reads the Verilator data that the test step leaves, so it follows
# it; the formal and mutant steps stand alone.
CI_STEPS := lint elab test coverage formal mutants

ci:
	@mkdir -p $(BUILD)/ci
	@run_step() { \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$1 > $(BUILD)/ci/$$1.log 2>&1; then result=pass; \
	  else result=fail; fi; \
	  echo "$$result $$(( $$(date +%s) - start ))" > $(BUILD)/ci/$$1.result; \
	}; \
	rm -f $(BUILD)/ci/*.result; \
	( run_step lint; run_step elab; run_step test; run_step coverage ) & \
	run_step formal & \
	run_step mutants & \
	wait; \
	passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  echo "== $$step"; cat $(BUILD)/ci/$$step.log; \
	  read -r result seconds < $(BUILD)/ci/$$step.result || result=fail; \
	  echo "== $$step: $$result in $$seconds s"; \
	  if [ "$$result" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "step $$step failed"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# ============================================================================
# Lint
# ============================================================================
BUILDS       := cluster fabric dispatch l2

lint: $(addprefix lint-,$(BUILDS))

# A build with waivers of its own keeps them in rtl/sau_<build>_lint.vlt
lint-%:
	@mkdir -p $(BUILD)
	$(VERILATOR) --lint-only -Wall -Wno-fatal --top-module sau_$* \
	  rtl/sau_lint.vlt $(wildcard rtl/sau_$*_lint.vlt) -f rtl/sau_$*.f $(SIM_FILES) > $(BUILD)/lint_$*.log 2>&1; \
	  status=$$?; cat $(BUILD)/lint_$*.log; [ $$status -eq 0 ]
	@! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_$*.log
	$(SLANG) --top sau_$* -f rtl/sau_$*.f $(SIM_FILES)

# ============================================================================
# Elaboration check
# ============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call ELAB_CMD,sau_$*,rtl/sau_$*.f,$(SIM_FILES))

# ============================================================================
# Tests
# ============================================================================
test: test-unit test-unit-vl test-model test-top test-top-vl test-fab test-fab-vl test-layout test-layout-vl \
      test-dispatch-model test-dispatch test-dispatch-vl test-l2 test-l2-vl

test-unit: $(addprefix $(BUILD)/unit/,$(addsuffix .pass,$(UNITS)))
test-unit-vl: $(addprefix $(BUILD)/unit-vl/,$(addsuffix .pass,$(UNITS)))

# A run passes only with exit status zero and a closing line with at least
# one check passed and none failed
RESULT_OK = grep -Eq '^[1-9][0-9]* passed, 0 failed' $(1) && ! grep -Eq '^[0-9]+ passed, [1-9]' $(1)

$(BUILD)/unit/%.pass: FORCE
	@mkdir -p $(dir $@)
	@rm -f $@
	@$(call SIM_CMD,dv/unit/$*/files.f,tb_$*,1,) > $(BUILD)/unit/$*.log 2>&1; \
	status=$$?; echo "unit $*: $$(grep -E "^[0-9]+ passed, [0-9]+ failed" $(BUILD)/unit/$*.log | tail -n 1)"; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(BUILD)/unit/$*.log) && touch $@

# Lint waivers of a unit bench, where it has them, go ahead of its files.
# The coverage data of a failed run are deleted.
$(BUILD)/unit-vl/%.pass: FORCE
	@mkdir -p $(BUILD)/unit-vl/$*
	@rm -f $@ $(BUILD)/unit-vl/$*.dat
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_COVER) $(VL_OPT) \
	  -j 2 --top-module tb_$* $(wildcard dv/unit/$*/lint.vlt) -f dv/unit/$*/files.f \
	  -Mdir $(BUILD)/unit-vl/$* -o vtb > $(BUILD)/unit-vl/$*.build.log 2>&1 \
	  || { echo "unit $* (Verilator): build failed"; exit 1; }
	@$(BUILD)/unit-vl/$*/vtb +verilator+seed+1 +seed=1 $(VL_RANDOM) \
	  +verilator+coverage+file+$(BUILD)/unit-vl/$*.dat > $(BUILD)/unit-vl/$*.log 2>&1; \
	status=$$?; echo "unit $* (Verilator): $$(grep -E "^[0-9]+ passed, [0-9]+ failed" $(BUILD)/unit-vl/$*.log | tail -n 1)"; \
	if [ $$status -eq 0 ] && $(call RESULT_OK,$(BUILD)/unit-vl/$*.log); then touch $@; \
	else rm -f $(BUILD)/unit-vl/$*.dat; exit 1; fi

# Reference model against its own directed cases, in the simulator of record
test-model:
	@mkdir -p $(BUILD)/model
	@$(call SIM_CMD,dv/tb/model_selftest.f,tb_model_selftest,1,) > $(BUILD)/model/selftest.log 2>&1; \
	status=$$?; echo "model self-test: $$(grep -E "^[0-9]+ passed, [0-9]+ failed" $(BUILD)/model/selftest.log | tail -n 1)"; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(BUILD)/model/selftest.log)

FORCE:

-include dv/dv.mk

# ============================================================================
# Protocol models (outside CI)
# ============================================================================
-include dv/murphi/model.mk

# ============================================================================
# Planted test bugs
# ============================================================================
include dv/mutants/mutants.mk

# ============================================================================
# Formal proofs
# ============================================================================
-include dv/formal/formal.mk
-include dv/fab.mk
-include dv/dispatch/dispatch.mk
-include dv/dispatch/model.mk
-include dv/l2/l2.mk
-include dv/layout.mk
-include syn/crossings.mk

# ============================================================================
# Coverage
# ============================================================================
include dv/cover/cover.mk

clean:
	rm -rf $(BUILD)
