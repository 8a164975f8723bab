# ============================================================================
# mutants.mk
# Run the planted test bugs against their tests
# ============================================================================

# Units whose own tests pass; their rows of the table run in CI
MUTANT_UNITS ?= mem_lane ingress doorbell lock_bank waiter drain resp fairness regs fabric_if \
                dsp_ingress dsp_queue dsp_launch dsp_resp dsp_monitor dsp_regs

# One table per block: the synchronization unit's and the job dispatcher's
MUTANT_TABLE := dv/mutants/mutants.tsv dv/mutants/dispatch_mutants.tsv
MUTANT_IDS   := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                  '!/^\#/ && index(units, " " $$2 " ") { print $$1 }' $(MUTANT_TABLE))
MUTANT_DIR   := $(BUILD)/mutants

.PHONY: mutants

mutants: $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(MUTANT_IDS)))
	@killed=$$(grep -l '^killed' $^ /dev/null | wc -l); \
	equivalent=$$(grep -l '^equivalent' $^ /dev/null | wc -l); \
	total=$(words $(MUTANT_IDS)); \
	echo "mutants: $$killed of $$total killed, $$equivalent proved equivalent"; \
	echo "$$((killed + equivalent)) passed, $$((total - killed - equivalent)) failed"; \
	[ $$((killed + equivalent)) -eq $$total ]

# A mutant is killed when its test fails at run time. A build error or a
# missing result line is no kill.
# Every run is redone, so a result never outlives a change of the design
$(MUTANT_DIR)/%.result: $(MUTANT_TABLE) FORCE
	@mkdir -p $(MUTANT_DIR)
	@test=$$(python3 dv/mutants/apply.py $* $(MUTANT_DIR)/$*) || exit 1; \
	cd $(MUTANT_DIR)/$* || exit 1; \
	case $$test in \
	  unit:*) unit=$${test#unit:}; \
	    $(call SIM_CMD,dv/unit/$$unit/files.f,tb_$$unit,1,) > run.log 2>&1 ;; \
	  top:*) name=$${test#top:}; \
	    $(call SIM_CMD,dv/tb/files.f,tb_cluster,1,+TEST=$$name) > run.log 2>&1 ;; \
	  dsp:*) name=$${test#dsp:}; \
	    $(call SIM_CMD,dv/dispatch/files.f,tb_dispatch,1,+TEST=$$name +SEED=1) > run.log 2>&1 ;; \
	esac; \
	status=$$?; cd - > /dev/null; \
	if [ $$status -ne 0 ] && grep -q '$(SIM_RUNTIME_MARK)' $(MUTANT_DIR)/$*/run.log; then \
	  echo "killed $* by $$test" > $@; \
	elif [ $$status -ne 0 ]; then \
	  echo "error $* ($$test did not run)" > $@; \
	elif [ -f dv/mutants/equiv/$*.ys ] && \
	     yosys -q -s dv/mutants/equiv/$*.ys > $(MUTANT_DIR)/$*/equiv.log 2>&1; then \
	  echo "equivalent $* (proved by dv/mutants/equiv/$*.ys)" > $@; \
	else \
	  echo "survived $* ($$test passed)" > $@; \
	fi; \
	cat $@
