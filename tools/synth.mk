# ============================================================================
# synth.mk
# Full-size synthesis and slow-corner timing report
# ============================================================================

# ============================================================================
# Builds and units
# ============================================================================
# Build NAME has its top sau_NAME, its file list rtl/sau_NAME.f and its
# constraints syn/sau_NAME.sdc, and writes into $(SYNTH_DIR)/NAME.
SYNTH_BUILDS    ?= cluster fabric dispatch l2
SYNTH_DIR       ?= $(or $(BUILD),build)/synth
SYNTH_THREADS   ?= $(shell nproc)

# Kept as their own hierarchy, so slack and cell tables name them. A name
# that the build does not hold stops the run, so the fabric interface is
# kept in the fabric build only, and the dispatcher has a list of its own.
SYNTH_UNITS         ?= sau_ingress sau_mem_lane sau_lock_bank sau_waiter \
                       sau_drain sau_resp sau_timebase sau_doorbell sau_regs \
                       sau_fairness
SYNTH_UNITS_cluster  = $(SYNTH_UNITS)
SYNTH_UNITS_fabric   = $(SYNTH_UNITS) sau_fabric_if
SYNTH_UNITS_dispatch = sau_dispatch_ingress sau_dispatch_launch \
                       sau_dispatch_resp sau_dispatch_monitor sau_dispatch_regs
SYNTH_UNITS_l2       = sau_l2_ingress sau_l2_tag sau_l2_track sau_l2_data \
                       sau_l2_resp sau_l2_drain sau_l2_axi sau_l2_maint sau_l2_regs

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

# The L2 holds the one-port data and tag macros and the 64-row register
# files of its sharer vectors.
SYNTH_MACRO_LIBS_l2 = $(SYNTH_LIB_DIR)/fakeram7_256x256.lib \
                      $(SYNTH_LIB_DIR)/fakeram7_64x256.lib \
                      $(SYNTH_LIB_DIR)/fakeregfile_64x64.lib

# The macro libraries count time in nanoseconds, so they are read after the
# cells, which set picoseconds for the run.
SYNTH_LIBS       = $(SYNTH_CELL_LIBS) $(or $(SYNTH_MACRO_LIBS_$(1)),$(SYNTH_MACRO_LIBS))

# Same cells as the platform keeps out of layout
SYNTH_DONT_USE  ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_REPORTS    = results.rpt worst_slack.rpt tns.rpt endpoints.rpt \
                   paths.rpt unit_slack.rpt unit_paths.rpt cells.rpt units.rpt

# ============================================================================
# Synthesis
# ============================================================================
SYNTH_TARGETS    = $(addprefix synth-,$(SYNTH_BUILDS))

.PHONY: synth $(SYNTH_TARGETS)

# Every build runs, also after one has failed, and each one must leave its
# own full set of reports.
synth:
	@failed=""; \
	for build in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || failed="$$failed $$build"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: failed:$$failed"; exit 1; fi; \
	echo "synth: $(SYNTH_BUILDS) done, summaries in $(SYNTH_DIR)/*/summary.txt"

$(SYNTH_TARGETS): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/sau_$*.f && test -f syn/sau_$*.sdc || { echo "synth: no build $*"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(addprefix $(SYNTH_DIR)/$*/,$(SYNTH_REPORTS) sau_$*.v summary.txt)
	@sha256sum syn/sau_$*.sdc $$(grep -v '^\s*\(#\|//\|$$\)' rtl/sau_$*.f) > $(SYNTH_DIR)/$*/sources.sha256
	@echo "synth: sau_$* into $(SYNTH_DIR)/$*"
	@start=$$(date +%s); \
	$(SYNTH) tools/synth.tcl \
	  -top      'sau_$*' \
	  -files    'rtl/sau_$*.f' \
	  -sdc      'syn/sau_$*.sdc' \
	  -out      '$(SYNTH_DIR)/$*' \
	  -threads  '$(SYNTH_THREADS)' \
	  -libs     '$(call SYNTH_LIBS,$*)' \
	  -dont_use '$(SYNTH_DONT_USE)' \
	  -units    '$(SYNTH_UNITS_$*)' \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s" > $(SYNTH_DIR)/$*/run_time.rpt; \
	if [ $$status -ne 0 ]; then \
	  tail -n 20 $(SYNTH_DIR)/$*/synth.log; \
	  echo "synth: synthesis of sau_$* failed ($$status), see $(SYNTH_DIR)/$*/synth.log"; \
	  exit 1; \
	fi
	@for report in $(SYNTH_REPORTS) sau_$*.v; do \
	  test -s $(SYNTH_DIR)/$*/$$report || { echo "synth: sau_$* $$report is missing"; exit 1; }; \
	done
	@grep -q 'slack'    $(SYNTH_DIR)/$*/worst_slack.rpt || { echo "synth: sau_$* has no worst slack"; exit 1; }
	@grep -q 'Endpoint' $(SYNTH_DIR)/$*/endpoints.rpt   || { echo "synth: sau_$* has no path list"; exit 1; }
	@grep -q '^total '  $(SYNTH_DIR)/$*/units.rpt       || { echo "synth: sau_$* has no unit counts"; exit 1; }
	@grep -q 'slack'    $(SYNTH_DIR)/$*/unit_paths.rpt  || { echo "synth: sau_$* has no unit paths"; exit 1; }
	@for unit in $(SYNTH_UNITS_$*); do \
	  grep -q "^$$unit " $(SYNTH_DIR)/$*/units.rpt || { echo "synth: sau_$* has no cell count for $$unit"; exit 1; }; \
	done
	@{ \
	  echo "== sau_$* at syn/sau_$*.sdc, ASAP7 RVT slow corner"; \
	  cat $(SYNTH_DIR)/$*/run_time.rpt; \
	  echo "== layout estimate"; \
	  grep -h 'FLOW-04[0-2]' $(SYNTH_DIR)/$*/synth.log; \
	  echo "== netlist timing, ideal clock, before repair"; \
	  cat $(SYNTH_DIR)/$*/worst_slack.rpt $(SYNTH_DIR)/$*/tns.rpt; \
	  echo "== ten worst endpoints"; \
	  cat $(SYNTH_DIR)/$*/endpoints.rpt; \
	  echo "== worst endpoint per unit"; \
	  cat $(SYNTH_DIR)/$*/unit_slack.rpt; \
	  echo "== cells per unit"; \
	  cat $(SYNTH_DIR)/$*/units.rpt; \
	} > $(SYNTH_DIR)/$*/summary.txt
	@cat $(SYNTH_DIR)/$*/summary.txt
