# ============================================================================
# synth.mk
# Full-size synthesis and slow-corner timing report
# ============================================================================

# ============================================================================
# Design and constraints
# ============================================================================
SYNTH_TOP       ?= sau_cluster
SYNTH_FILES     ?= rtl/sau_cluster.f
SYNTH_SDC       ?= syn/sau_cluster.sdc
SYNTH_DIR       ?= $(or $(BUILD),build)/synth
SYNTH_THREADS   ?= $(shell nproc)

SYNTH_UNITS     ?= sau_ingress sau_mem_lane sau_lock_bank sau_waiter \
                   sau_drain sau_resp sau_timebase sau_doorbell sau_regs

# ============================================================================
# ASAP7 slow corner
# ============================================================================
SYNTH_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS  = $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = $(SYNTH_LIB_DIR)/fakeregfile_128x64.lib

# The macro library counts time in nanoseconds, so it is read after the
# cells, which set picoseconds for the run.
SYNTH_LIBS       = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# Same cells as the platform keeps out of layout
SYNTH_DONT_USE  ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_REPORTS    = results.rpt worst_slack.rpt tns.rpt endpoints.rpt \
                   paths.rpt unit_slack.rpt cells.rpt units.rpt

# ============================================================================
# Synthesis
# ============================================================================
.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(addprefix $(SYNTH_DIR)/,$(SYNTH_REPORTS) $(SYNTH_TOP).v summary.txt)
	@sha256sum $(SYNTH_SDC) $$(grep -v '^\s*\(#\|//\|$$\)' $(SYNTH_FILES)) > $(SYNTH_DIR)/sources.sha256
	@start=$$(date +%s); \
	$(SYNTH) tools/synth.tcl \
	  -top      '$(SYNTH_TOP)' \
	  -files    '$(SYNTH_FILES)' \
	  -sdc      '$(SYNTH_SDC)' \
	  -out      '$(SYNTH_DIR)' \
	  -threads  '$(SYNTH_THREADS)' \
	  -libs     '$(SYNTH_LIBS)' \
	  -dont_use '$(SYNTH_DONT_USE)' \
	  -units    '$(SYNTH_UNITS)' \
	  > $(SYNTH_DIR)/synth.log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s" > $(SYNTH_DIR)/run_time.rpt; \
	if [ $$status -ne 0 ]; then \
	  tail -n 20 $(SYNTH_DIR)/synth.log; \
	  echo "synth: synthesis failed ($$status), see $(SYNTH_DIR)/synth.log"; \
	  exit 1; \
	fi
	@for report in $(SYNTH_REPORTS) $(SYNTH_TOP).v; do \
	  test -s $(SYNTH_DIR)/$$report || { echo "synth: $$report is missing"; exit 1; }; \
	done
	@grep -q 'slack'    $(SYNTH_DIR)/worst_slack.rpt || { echo "synth: no worst slack"; exit 1; }
	@grep -q 'Endpoint' $(SYNTH_DIR)/endpoints.rpt   || { echo "synth: no path list"; exit 1; }
	@grep -q '^total '  $(SYNTH_DIR)/units.rpt       || { echo "synth: no unit counts"; exit 1; }
	@{ \
	  echo "== $(SYNTH_TOP) at $(SYNTH_SDC), ASAP7 RVT slow corner"; \
	  cat $(SYNTH_DIR)/run_time.rpt; \
	  echo "== layout estimate"; \
	  grep -h 'FLOW-04[0-2]' $(SYNTH_DIR)/synth.log; \
	  echo "== netlist timing, ideal clock, before repair"; \
	  cat $(SYNTH_DIR)/worst_slack.rpt $(SYNTH_DIR)/tns.rpt; \
	  echo "== ten worst endpoints"; \
	  cat $(SYNTH_DIR)/endpoints.rpt; \
	  echo "== worst endpoint per unit"; \
	  cat $(SYNTH_DIR)/unit_slack.rpt; \
	  echo "== cells per unit"; \
	  cat $(SYNTH_DIR)/units.rpt; \
	} > $(SYNTH_DIR)/summary.txt
	@cat $(SYNTH_DIR)/summary.txt
