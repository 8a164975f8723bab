# ============================================================================
# Makefile
# Lint, test, elaboration and model checks
# ============================================================================

include tools/tools.mk
include tools/synth.mk

BUILD        ?= build
VERILATOR    ?= verilator
SLANG        ?= slang
SIM_FILES    := rtl/asap7/fakeregfile_128x64.sv
UNITS        := mem_lane lock_bank drain ingress doorbell fairness

.PHONY: all ci lint elab test test-unit test-unit-vl model clean

all: lint test elab

# What CI runs: every step, then one closing line over the steps
ci:
	@passed=0; failed=0; \
	for step in lint elab test mutants; do \
	  if $(MAKE) --no-print-directory $$step; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "step $$step failed"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# ============================================================================
# Lint
# ============================================================================
lint:
	@mkdir -p $(BUILD)
	$(VERILATOR) --lint-only -Wall -Wno-fatal --top-module sau_cluster \
	  rtl/sau_lint.vlt -f rtl/sau_cluster.f $(SIM_FILES) 2>&1 | tee $(BUILD)/lint_verilator.log
	@! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_verilator.log
	$(SLANG) --top sau_cluster -f rtl/sau_cluster.f $(SIM_FILES)

# ============================================================================
# Elaboration check
# ============================================================================
elab:
	$(call ELAB_CMD,sau_cluster,rtl/sau_cluster.f,$(SIM_FILES))

# ============================================================================
# Tests
# ============================================================================
test: test-unit test-unit-vl test-top test-top-vl

test-unit:
	@mkdir -p $(BUILD)/unit
	@for unit in $(UNITS); do \
	  echo "== unit $$unit"; \
	  $(call SIM_CMD,dv/unit/$$unit/files.f,tb_$$unit,1,) > $(BUILD)/unit/$$unit.log 2>&1; \
	  status=$$?; tail -n 1 $(BUILD)/unit/$$unit.log; \
	  grep -Eq '^[0-9]+ passed, 0 failed' $(BUILD)/unit/$$unit.log && [ $$status -eq 0 ] || exit 1; \
	done

test-unit-vl:
	@mkdir -p $(BUILD)/unit-vl
	@for unit in $(UNITS); do \
	  echo "== unit $$unit (Verilator)"; \
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    --top-module tb_$$unit -f dv/unit/$$unit/files.f \
	    -Mdir $(BUILD)/unit-vl/$$unit -o vtb > $(BUILD)/unit-vl/$$unit.build.log 2>&1 || exit 1; \
	  $(BUILD)/unit-vl/$$unit/vtb +verilator+seed+1 > $(BUILD)/unit-vl/$$unit.log 2>&1; \
	  status=$$?; tail -n 1 $(BUILD)/unit-vl/$$unit.log; \
	  grep -Eq '^[0-9]+ passed, 0 failed' $(BUILD)/unit-vl/$$unit.log && [ $$status -eq 0 ] || exit 1; \
	done

-include dv/dv.mk

# ============================================================================
# Protocol models (outside CI)
# ============================================================================
-include dv/murphi/model.mk

# ============================================================================
# Planted test bugs
# ============================================================================
include dv/mutants/mutants.mk

clean:
	rm -rf $(BUILD)
