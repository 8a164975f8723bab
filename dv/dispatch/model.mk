# ============================================================================
# model.mk
# Dispatcher reference model self-test
# ============================================================================

DISPATCH_MODEL_FILES := dv/dispatch/model_selftest.f
DISPATCH_MODEL_TOP   := tb_dispatch_model_selftest
DISPATCH_MODEL_DIR   := $(BUILD)/dispatch-model

.PHONY: test-dispatch-model test-dispatch-model-vl

# Reference model against its own directed cases, in the simulator of record
test-dispatch-model:
	@mkdir -p $(DISPATCH_MODEL_DIR)
	@$(call SIM_CMD,$(DISPATCH_MODEL_FILES),$(DISPATCH_MODEL_TOP),1,) > $(DISPATCH_MODEL_DIR)/selftest.log 2>&1; \
	status=$$?; echo "dispatch model self-test: $$(grep -E "^[0-9]+ passed, [0-9]+ failed" $(DISPATCH_MODEL_DIR)/selftest.log | tail -n 1)"; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(DISPATCH_MODEL_DIR)/selftest.log)

# The same cases in Verilator
test-dispatch-model-vl:
	@mkdir -p $(DISPATCH_MODEL_DIR)/vl
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_OPT) -j 2 \
	  --top-module $(DISPATCH_MODEL_TOP) -f $(DISPATCH_MODEL_FILES) \
	  -Mdir $(DISPATCH_MODEL_DIR)/vl -o vtb > $(DISPATCH_MODEL_DIR)/selftest-vl.build.log 2>&1 \
	  || { echo "dispatch model self-test (Verilator): build failed"; exit 1; }
	@$(DISPATCH_MODEL_DIR)/vl/vtb +verilator+seed+1 > $(DISPATCH_MODEL_DIR)/selftest-vl.log 2>&1; \
	status=$$?; echo "dispatch model self-test (Verilator): $$(grep -E "^[0-9]+ passed, [0-9]+ failed" $(DISPATCH_MODEL_DIR)/selftest-vl.log | tail -n 1)"; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(DISPATCH_MODEL_DIR)/selftest-vl.log)
