# ============================================================================
# pnr.mk
# Synthesis, layout, equivalence and gate level of the laid-out builds
# ============================================================================

# ============================================================================
# Design and settings
# ============================================================================
PNR_TOP        ?= sau_cluster_layout
PNR_FILES      ?= syn/layout/files.f
PNR_SDC        ?= syn/layout/sau_cluster_layout.sdc
PNR_CONFIG     ?= syn/layout/config.mk
PNR_REPORT     ?= syn/layout/layout_report.py
PNR_DIR        ?= $(or $(BUILD),build)/pnr
PNR_THREADS    ?= 3
PNR_EXE        ?= $(shell command -v $(PNR))
PNR_MACRO_COUNT ?= 2
PNR_CELL_LIMIT ?= 0
EQ_WALL        ?= 3600
EQ_GOLDEN_X    ?= free

PNR_SYNTH_DIR   = $(PNR_DIR)/synth
PNR_FLOW_DIR    = $(PNR_DIR)/flow
PNR_EQ_DIR      = $(PNR_DIR)/eq
PNR_GATE_DIR    = $(PNR_DIR)/gate
PNR_NETLIST     = $(PNR_SYNTH_DIR)/$(PNR_TOP).v
PNR_RESULTS     = $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS     = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS        = $(PNR_FLOW_DIR)/logs/asap7/$(PNR_TOP)/base
PNR_ROUTED      = $(PNR_RESULTS)/6_final.v

# ============================================================================
# ASAP7 libraries
# ============================================================================
PNR_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS   = $(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS  = $(PNR_LIB_DIR)/fakeregfile_128x64.lib
PNR_MACROS      = fakeregfile_128x64

# Cells first, because the first library sets picoseconds for the run
PNR_LIBS        = $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)
PNR_DONT_USE   ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ASAP7 cell models for gate-level runs
PNR_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELL_MODELS = $(wildcard $(PNR_CELL_MODEL_DIR)/*RVT*.v) $(PNR_CELL_MODEL_DIR)/empty.v
PNR_GATE_FILES ?= syn/layout/gate/files.f
PNR_GATE_TOP   ?= tb_layout_reset
PNR_GATE_SEED  ?= 1
PNR_GATE_TEST  ?= smoke_atomic
PNR_TOP_FILES   = $(PNR_GATE_DIR)/tb_cluster_files.f

.PHONY: pnr pnr-synth pnr-flow pnr-eq pnr-gate pnr-gate-top pnr-report pnr-full

# ============================================================================
# Whole sign-off run
# ============================================================================
# A failed step stops the run only where later steps need its output
# (synthesis, layout), so one run shows every figure it can. The target
# fails if any step did.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE)"   || { echo "pnr: $(PNR) is not on PATH"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/steps.rpt
	@failed=0; \
	for step in pnr-synth pnr-gate pnr-gate-top pnr-flow pnr-eq pnr-report; do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$step; then result=pass; \
	  else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-12s %-5s %6d s\n' $$step $$result $$(( $$(date +%s) - start )) >> $(PNR_DIR)/steps.rpt; \
	  case "$$step:$$result" in pnr-synth:FAIL|pnr-flow:FAIL) break ;; esac; \
	done; \
	echo "== pnr steps"; cat $(PNR_DIR)/steps.rpt; \
	[ $$failed -eq 0 ]

# ============================================================================
# Synthesis at the layout size
# ============================================================================
pnr-synth:
	@rm -rf $(PNR_SYNTH_DIR)
	@mkdir -p $(PNR_SYNTH_DIR)
	@$(SYNTH) --top $(PNR_TOP) \
	  $(addprefix --lib ,$(PNR_LIBS)) \
	  $(addprefix --dont-use ,$(PNR_DONT_USE)) \
	  --sdc $(PNR_SDC) \
	  --same-polarity \
	  --threads $(PNR_THREADS) \
	  --stages $(PNR_SYNTH_DIR)/stages \
	  -o $(PNR_NETLIST) \
	  -f $(PNR_FILES) \
	  > $(PNR_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_SYNTH_DIR)/synth.log; echo "pnr-synth: synthesis failed"; exit 1; }
	@test -s $(PNR_NETLIST) || { echo "pnr-synth: no netlist"; exit 1; }
	@grep 'FLOW-040' $(PNR_SYNTH_DIR)/synth.log > $(PNR_SYNTH_DIR)/estimate.rpt \
	  || { echo "pnr-synth: no cell count in the log"; exit 1; }
	@cat $(PNR_SYNTH_DIR)/estimate.rpt

# ============================================================================
# Place and route under the stock flow
# ============================================================================
# The flow runs in its own folder, because it writes results, reports and
# logs below the current one.
pnr-flow:
	@test -s $(PNR_NETLIST) || { echo "pnr-flow: run pnr-synth first"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_FLOW_DIR)
	@cd $(PNR_FLOW_DIR) && /usr/bin/time -v -o usage.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  NUM_CORES=$(PNR_THREADS) \
	  finish > flow.log 2>&1 \
	  || { tail -n 30 flow.log; echo "pnr-flow: the flow failed, see $(PNR_FLOW_DIR)/flow.log"; exit 1; }
	@test -s $(PNR_ROUTED) || { echo "pnr-flow: no routed netlist"; exit 1; }

# ============================================================================
# Equivalence of the routed netlist and the RTL
# ============================================================================
# The checker refuses inputs in its working folder and paths through links,
# so the job runs in the real folder with its inputs one level down. The
# macros are compared at their pins. The netlist must agree whatever an x
# of the reference holds (golden_x: free); the reference findings list any
# x and are copied into eq.rpt.
pnr-eq:
	@test -s $(PNR_ROUTED) || { echo "pnr-eq: no routed netlist"; exit 1; }
	@rm -rf $(PNR_EQ_DIR)
	@mkdir -p $(PNR_EQ_DIR)/in
	@$(SYNTH) ref --top $(PNR_TOP) \
	  $(addprefix --lib ,$(PNR_LIBS)) \
	  --findings $(PNR_EQ_DIR)/in/ref.found \
	  -o $(PNR_EQ_DIR)/in/ref.v \
	  -f $(PNR_FILES) \
	  > $(PNR_EQ_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(PNR_EQ_DIR)/ref.log; echo "pnr-eq: no reference"; exit 1; }
	@cp $(PNR_ROUTED) $(PNR_EQ_DIR)/in/routed.v
	@cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQ_DIR)/in/stages
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$$(echo $(PNR_LIBS) | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'eq.json'"; \
	  echo "log_file: 'eq.log'"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	  echo "threads: $(PNR_THREADS)"; \
	} > $(PNR_EQ_DIR)/job.yaml
	@cd $(PNR_EQ_DIR) && $(EQCHECK) --config job.yaml > eq.out 2>&1; \
	status=$$?; \
	{ \
	  echo "exit $$status"; \
	  grep 'Verdict' eq.out; \
	  echo "x in the reference:"; \
	  grep '^x ' in/ref.found; \
	} > eq.rpt; \
	cat eq.rpt; \
	if [ $$status -ne 0 ]; then echo "pnr-eq: not proved (exit $$status)"; exit 1; fi

# ============================================================================
# Gate level from X
# ============================================================================
pnr-gate:
	@test -s $(PNR_NETLIST) || { echo "pnr-gate: run pnr-synth first"; exit 1; }
	@mkdir -p $(PNR_GATE_DIR)
	@$(SIM_RUN) -f $(PNR_GATE_FILES) $(PNR_CELL_MODELS) $(PNR_NETLIST) -nospecify \
	  --top $(PNR_GATE_TOP) --seed $(PNR_GATE_SEED) \
	  > $(PNR_GATE_DIR)/$(PNR_GATE_TOP).log 2>&1; \
	status=$$?; tail -n 3 $(PNR_GATE_DIR)/$(PNR_GATE_TOP).log; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(PNR_GATE_DIR)/$(PNR_GATE_TOP).log)

# ============================================================================
# Cluster test on the netlist
# ============================================================================
# The cluster testbench runs at the layout size with the netlist behind a
# stand-in for sau_cluster. The lock-invariant checker binds into the lock
# banks, which the flat netlist lacks, so its files are left out.
pnr-gate-top:
	@test -s $(PNR_NETLIST) || { echo "pnr-gate-top: run pnr-synth first"; exit 1; }
	@mkdir -p $(PNR_GATE_DIR)
	@{ \
	  echo rtl/sau_pkg.sv; \
	  echo syn/layout/gate/sau_cluster_gate.sv; \
	  grep -v -e '^-f rtl/' -e '^dv/formal/' dv/tb/files.f; \
	} > $(PNR_TOP_FILES)
	@$(SIM_RUN) -f $(PNR_TOP_FILES) $(PNR_CELL_MODELS) $(PNR_NETLIST) -nospecify \
	  --top tb_cluster --seed $(PNR_GATE_SEED) +define+SAU_TB_CFG=SauLayoutCfg \
	  +TEST=$(PNR_GATE_TEST) +SEED=$(PNR_GATE_SEED) \
	  > $(PNR_GATE_DIR)/$(PNR_GATE_TEST).log 2>&1; \
	status=$$?; tail -n 3 $(PNR_GATE_DIR)/$(PNR_GATE_TEST).log; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(PNR_GATE_DIR)/$(PNR_GATE_TEST).log)

# ============================================================================
# Layout figures against their targets
# ============================================================================
pnr-report:
	@python3 $(PNR_REPORT) \
	  --reports $(PNR_REPORTS) \
	  --logs    $(PNR_LOGS) \
	  --results $(PNR_RESULTS) \
	  --usage   $(PNR_FLOW_DIR)/usage.txt \
	  --macros  $(PNR_MACRO_COUNT) \
	  --cell-limit $(PNR_CELL_LIMIT) \
	  --out     $(PNR_DIR)/layout.rpt

# ============================================================================
# Full-size cluster build
# ============================================================================
# The same steps at SauClusterCfg with the full-size constraints and flow
# settings, in a folder of their own. The 32 macros are placed as an array
# computed from their count. The routed netlist is checked as a whole, which
# took 43 minutes and 7.6 GiB on 4 shared threads, so the check gets a
# longer budget than at the layout size.
PNR_FULL_DIR     ?= $(or $(BUILD),build)/pnr-full
PNR_FULL_THREADS ?= $(shell nproc)
PNR_FULL_VARS     = PNR_TOP=sau_cluster \
                    PNR_FILES=syn/layout/files_full.f \
                    PNR_SDC=syn/layout/sau_cluster_full.sdc \
                    PNR_CONFIG=syn/layout/config_full.mk \
                    PNR_DIR=$(PNR_FULL_DIR) \
                    PNR_THREADS=$(PNR_FULL_THREADS) \
                    PNR_MACRO_COUNT=32 \
                    EQ_WALL=7200

pnr-full:
	@test -n "$(FLOW_HOME)" || { echo "pnr-full: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE)"   || { echo "pnr-full: $(PNR) is not on PATH"; exit 1; }
	@mkdir -p $(PNR_FULL_DIR)
	@rm -f $(PNR_FULL_DIR)/steps.rpt
	@failed=0; \
	for step in $(or $(PNR_FULL_STEPS),pnr-synth pnr-flow pnr-report pnr-eq); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$step $(PNR_FULL_VARS); then result=pass; \
	  else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-12s %-5s %6d s\n' $$step $$result $$(( $$(date +%s) - start )) >> $(PNR_FULL_DIR)/steps.rpt; \
	  case "$$step:$$result" in pnr-synth:FAIL|pnr-flow:FAIL) break ;; esac; \
	done; \
	echo "== pnr-full steps"; cat $(PNR_FULL_DIR)/steps.rpt; \
	[ $$failed -eq 0 ]
