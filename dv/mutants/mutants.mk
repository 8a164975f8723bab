# ============================================================================
# mutants.mk
# Run the planted test bugs against their tests
# ============================================================================

# Units whose own tests pass; their rows of the table run in CI
MUTANT_UNITS ?= mem_lane ingress doorbell lock_bank waiter drain resp fairness regs fabric_if \
                dsp_ingress dsp_queue dsp_launch dsp_resp dsp_monitor dsp_regs \
                l2_ingress l2_tag l2_track l2_data l2_resp l2_drain l2_axi l2_maint l2_regs

# One table per block: the synchronization unit's, the job dispatcher's and
# the shared L2's
MUTANT_TABLE := dv/mutants/mutants.tsv dv/mutants/dispatch_mutants.tsv dv/mutants/l2_mutants.tsv
MUTANT_IDS   := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                  '!/^\#/ && index(units, " " $$2 " ") { print $$1 }' $(MUTANT_TABLE))
MUTANT_DIR   := $(BUILD)/mutants

.PHONY: mutants

# Every test that a row names is first run on the design as it is, with the
# same command. A kill counts only where that run passes, so a test that
# fails by itself cannot kill.
MUTANT_TESTS := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
                  '!/^\#/ && index(units, " " $$2 " ") { print $$6 }' $(MUTANT_TABLE) | sort -u)
MUTANT_BASES := $(addprefix $(MUTANT_DIR)/base-,$(addsuffix .result,$(subst :,--,$(MUTANT_TESTS))))

# A table may waive at most two of its rows. A waived row holds its reason in
# a ninth column, and counts as waived only where its test passes.
MUTANT_WAIVERS := $(shell awk -F'\t' '!/^\#/ && $$9 != "" { print $$1 }' $(MUTANT_TABLE))
MUTANT_WAIVED_MAX := 2

mutants: $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(MUTANT_IDS))) $(MUTANT_BASES)
	@results="$(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(MUTANT_IDS)))"; \
	killed=$$(grep -l '^killed' $$results /dev/null | wc -l); \
	equivalent=$$(grep -l '^equivalent' $$results /dev/null | wc -l); \
	waived=$$(grep -l '^waived' $$results /dev/null | wc -l); \
	total=$(words $(MUTANT_IDS)); \
	bases=$$(grep -l '^passed' $(MUTANT_BASES) /dev/null | wc -l); \
	echo "mutants: $$killed of $$total killed, $$equivalent proved equivalent, $$waived waived"; \
	echo "mutants: $$bases of $(words $(MUTANT_BASES)) tests pass on the design as it is"; \
	grep -h '^failed' $(MUTANT_BASES) /dev/null; \
	grep -h '^\(survived\|error\)' $$results /dev/null; \
	over=$$(for table in $(MUTANT_TABLE); do \
	  awk -F'\t' -v table=$$table '!/^\#/ && $$9 != "" { n++ } \
	    END { if (n > $(MUTANT_WAIVED_MAX)) print table ": " n " rows waived" }' $$table; done); \
	if [ -n "$$over" ]; then echo "$$over, at most $(MUTANT_WAIVED_MAX) are allowed"; waived=0; fi; \
	if [ $$bases -ne $(words $(MUTANT_BASES)) ]; then killed=0; equivalent=0; waived=0; fi; \
	caught=$$((killed + equivalent + waived)); \
	echo "$$caught passed, $$((total - caught)) failed"; \
	[ $$caught -eq $$total ]

# The test on the design as it is, run in a copy as the mutants are
$(MUTANT_DIR)/base-%.result: FORCE
	@mkdir -p $(MUTANT_DIR)/base-$*
	@rm -rf $(MUTANT_DIR)/base-$*/rtl $(MUTANT_DIR)/base-$*/dv
	@cp -r rtl dv $(MUTANT_DIR)/base-$*/
	@test=$$(echo $* | sed 's/--/:/'); \
	cd $(MUTANT_DIR)/base-$* || exit 1; \
	$(call MUTANT_RUN) > run.log 2>&1; \
	status=$$?; cd - > /dev/null; \
	if [ $$status -eq 0 ]; then echo "passed $$test" > $@; \
	else echo "failed $$test on the design as it is ($(MUTANT_DIR)/base-$*/run.log)" > $@; fi

# One test of the table, named in $$test, in the current folder
MUTANT_RUN = case $$test in \
	  unit:*) unit=$${test\#unit:}; \
	    $(call SIM_CMD,dv/unit/$$unit/files.f,tb_$$unit,1,) ;; \
	  top:*) name=$${test\#top:}; \
	    $(call SIM_CMD,dv/tb/files.f,tb_cluster,1,+TEST=$$name) ;; \
	  dsp:*) name=$${test\#dsp:}; \
	    $(call SIM_CMD,dv/dispatch/files.f,tb_dispatch,1,+TEST=$$name +SEED=1) ;; \
	  l2:*) name=$${test\#l2:}; \
	    $(call SIM_CMD,dv/l2/files.f,tb_l2,1,$(call SIM_RANDOM_START,1,sau_l2) +TEST=$$name +SEED=1) ;; \
	  *) false ;; \
	esac

# Mutants that no test can kill, with the module that the proof compares
#   M20  drain unit at the cluster configuration
#   D08  queue at the full configuration, where the last entry but one never
#        pulls from two places behind it
#   D29  register block at the full configuration, where the counter's
#        accelerator field cannot reach num_acc
#   L22  L2 drain unit at the full configuration, whose 20 ports stay below
#        the 32 that the port field holds
MUTANT_EQUIV  := M20:sau_drain D08:sau_dispatch_queue D29:sau_dispatch_regs L22:sau_l2_drain
MUTANT_PROOF  := dv/mutants/equiv/mutant_equiv.tcl
mutant_module  = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_EQUIV)))

# Mutants that change only constants or checks of elaboration. The module is
# elaborated from the design and from the mutated copy at the full
# configuration, flattened and optimized, and written without source
# positions, each in a yosys run of its own so that generated names are
# numbered alike. The proof passes where the two netlists are identical line
# for line. A signal-by-signal proof of these modules did not finish at the
# full configuration.
#   L03  L2 ingress, where 64 sets per bank take the pair bit under either
#        compare
#   L20  L2 responses, whose 20 ports stay below the 32 that the port field
#        holds, so neither copy elaborates the check
MUTANT_SAME   := L03:sau_l2_ingress L20:sau_l2_resp
MUTANT_NETLIST := dv/mutants/equiv/mutant_netlist.tcl
mutant_same    = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_SAME)))

# Netlists of $(1) from the design and from the copy in $(2), compared
MUTANT_SAME_PROOF = yosys -q -p "tcl $(MUTANT_NETLIST) rtl $(1) $(2)/design.il" && \
                    yosys -q -p "tcl $(MUTANT_NETLIST) $(2)/rtl $(1) $(2)/mutant.il" && \
                    cmp $(2)/design.il $(2)/mutant.il

# Mutants that change register contents that no output reads, proved at a
# small configuration of the package. Both copies are written as AIGER files
# with the reset asserted in the first cycle, and ABC's property-directed
# reachability proves that their outputs agree in every cycle. Registers
# without a reset start from free values. The two map files must match, so
# that the inputs of both files pair up by position. An undecided proof
# counts as no proof.
# Entries take the form ID:MODULE:CONFIG.
MUTANT_FORMAL :=
MUTANT_AIGER  := dv/mutants/equiv/mutant_aiger.tcl
MUTANT_PDR_SECONDS ?= 600
mutant_formal  = $(subst :, ,$(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_FORMAL))))

# Module $(1) at configuration $(2), from the design and from the copy in $(3)
MUTANT_FORMAL_PROOF = yosys -q -p "tcl $(MUTANT_AIGER) rtl $(1) $(2) $(3)/design" && \
                      yosys -q -p "tcl $(MUTANT_AIGER) $(3)/rtl $(1) $(2) $(3)/mutant" && \
                      cmp $(3)/design.map $(3)/mutant.map && \
                      TMPDIR=/tmp yosys-abc -c "miter -n $(3)/design.aig $(3)/mutant.aig; strash; \
                        pdr -T $(MUTANT_PDR_SECONDS)" > $(3)/pdr.log 2>&1 && \
                      grep -q '^Property proved' $(3)/pdr.log

# A mutant is killed when its test fails at run time. A build error or a
# missing result line is no kill. A survivor counts as equivalent only
# where its proof passes.
# Every run is redone, so a result never outlives a change of the design
$(MUTANT_DIR)/%.result: $(MUTANT_TABLE) FORCE
	@mkdir -p $(MUTANT_DIR)
	@test=$$(python3 dv/mutants/apply.py $* $(MUTANT_DIR)/$*) || exit 1; \
	cd $(MUTANT_DIR)/$* || exit 1; \
	$(call MUTANT_RUN) > run.log 2>&1; \
	status=$$?; cd - > /dev/null; \
	if [ $$status -ne 0 ] && grep -q '$(SIM_RUNTIME_MARK)' $(MUTANT_DIR)/$*/run.log; then \
	  echo "killed $* by $$test" > $@; \
	elif [ $$status -ne 0 ]; then \
	  echo "error $* ($$test did not run)" > $@; \
	elif [ -n "$(call mutant_module,$*)" ] && \
	     yosys -q -p "tcl $(MUTANT_PROOF) $* $(call mutant_module,$*) $(MUTANT_DIR)" \
	       > $(MUTANT_DIR)/$*/equiv.log 2>&1; then \
	  echo "equivalent $* (proved on $(call mutant_module,$*) by $(MUTANT_PROOF))" > $@; \
	elif [ -n "$(call mutant_same,$*)" ] && \
	     { $(call MUTANT_SAME_PROOF,$(call mutant_same,$*),$(MUTANT_DIR)/$*); } \
	       > $(MUTANT_DIR)/$*/equiv.log 2>&1; then \
	  echo "equivalent $* (netlists of $(call mutant_same,$*) identical by $(MUTANT_NETLIST))" > $@; \
	elif [ -n "$(call mutant_formal,$*)" ] && \
	     { $(call MUTANT_FORMAL_PROOF,$(word 1,$(call mutant_formal,$*)),$(word 2,$(call mutant_formal,$*)),$(MUTANT_DIR)/$*); } \
	       > $(MUTANT_DIR)/$*/equiv.log 2>&1; then \
	  echo "equivalent $* (proved on $(word 1,$(call mutant_formal,$*)) at $(word 2,$(call mutant_formal,$*)) by $(MUTANT_AIGER) and ABC)" > $@; \
	elif [ -n "$(filter $*,$(MUTANT_WAIVERS))" ]; then \
	  echo "waived $* ($$test passed): $$(awk -F'\t' '$$1 == "$*" { print $$9 }' $(MUTANT_TABLE))" > $@; \
	else \
	  echo "survived $* ($$test passed)" > $@; \
	fi; \
	cat $@
