# ============================================================================
# crossings.mk
# Netlist checks of the signals between blocks
# ============================================================================

CROSSINGS_BUILDS ?= l2 cluster fabric dispatch
CROSSINGS_LOG     = $(SYNTH_DIR)/crossings.log

.PHONY: crossings

# Netlists of make synth, read with the cells that synthesis read
crossings:
	@test -n "$(FLOW_HOME)" || { echo "crossings: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@yosys -q -l $(SYNTH_DIR)/crossings.yosys.log -c syn/crossings.tcl -- $(SYNTH_DIR) \
	  $(foreach build,$(CROSSINGS_BUILDS),$(build) '$(call SYNTH_LIBS,$(build))') \
	  | tee $(CROSSINGS_LOG); exit $${PIPESTATUS[0]}
