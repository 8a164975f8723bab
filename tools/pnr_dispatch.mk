# ============================================================================
# pnr_dispatch.mk
# Synthesis, layout, equivalence and gate level of the job dispatcher
# ============================================================================

# ============================================================================
# Design and settings
# ============================================================================
# The netlist is built against the synthesis constraints, which hold the
# house's setup uncertainty, and laid out against the layout constraints.
DSP_PNR_TOP        = sau_dispatch
DSP_PNR_FILES      = rtl/sau_dispatch.f
DSP_PNR_SYNTH_SDC  = syn/sau_dispatch.sdc
DSP_PNR_CONFIG     = syn/dispatch/config.mk
DSP_PNR_REPORT     = syn/dispatch/layout_report.py
DSP_PNR_DIR       ?= $(or $(BUILD),build)/pnr-dispatch
DSP_PNR_THREADS   ?= 4
DSP_PNR_EXE       ?= $(shell command -v $(PNR))
DSP_EQ_WALL       ?= 3600

DSP_PNR_SYNTH_DIR  = $(DSP_PNR_DIR)/synth
DSP_PNR_FLOW_DIR   = $(DSP_PNR_DIR)/flow
DSP_PNR_EQ_DIR     = $(DSP_PNR_DIR)/eq
DSP_PNR_GATE_DIR   = $(DSP_PNR_DIR)/gate
DSP_PNR_NETLIST    = $(DSP_PNR_SYNTH_DIR)/$(DSP_PNR_TOP).v
DSP_PNR_RESULTS    = $(DSP_PNR_FLOW_DIR)/results/asap7/$(DSP_PNR_TOP)/base
DSP_PNR_REPORTS    = $(DSP_PNR_FLOW_DIR)/reports/asap7/$(DSP_PNR_TOP)/base
DSP_PNR_LOGS       = $(DSP_PNR_FLOW_DIR)/logs/asap7/$(DSP_PNR_TOP)/base
DSP_PNR_ROUTED     = $(DSP_PNR_RESULTS)/6_final.v

# The block has no macros, so the cells of the slow corner are enough
DSP_PNR_LIBS       = $(SYNTH_CELL_LIBS)

# ============================================================================
# Gate-level runs
# ============================================================================
# The netlist's top is renamed, so a stand-in with the RTL's parameters can
# take the name sau_dispatch under the top-level testbench.
DSP_GATE_MODELS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                     $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
DSP_GATE_NETLIST   = $(DSP_PNR_GATE_DIR)/sau_dispatch_netlist.v
DSP_GATE_RESET     = tb_dispatch_reset
DSP_GATE_TEST     ?= dsp_smoke
DSP_GATE_SEED     ?= 1
DSP_GATE_TOP_FILES = $(DSP_PNR_GATE_DIR)/tb_dispatch_files.f

DSP_PNR_STEPS     ?= pnr-dispatch-synth pnr-dispatch-gate pnr-dispatch-gate-top \
                     pnr-dispatch-flow pnr-dispatch-eq pnr-dispatch-report

.PHONY: pnr-dispatch pnr-dispatch-synth pnr-dispatch-flow pnr-dispatch-eq \
        pnr-dispatch-gate pnr-dispatch-gate-top pnr-dispatch-report

# ============================================================================
# Whole sign-off run
# ============================================================================
# A failed step stops the run only where later steps need its output, so
# one run shows every figure it can. The target fails if any step did.
pnr-dispatch:
	@test -n "$(FLOW_HOME)"    || { echo "pnr-dispatch: FLOW_HOME is not set"; exit 1; }
	@test -n "$(DSP_PNR_EXE)"  || { echo "pnr-dispatch: $(PNR) is not on PATH"; exit 1; }
	@mkdir -p $(DSP_PNR_DIR)
	@rm -f $(DSP_PNR_DIR)/steps.rpt
	@failed=0; \
	for step in $(DSP_PNR_STEPS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$step; then result=pass; \
	  else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-22s %-5s %6d s\n' $$step $$result $$(( $$(date +%s) - start )) >> $(DSP_PNR_DIR)/steps.rpt; \
	  case "$$step:$$result" in pnr-dispatch-synth:FAIL|pnr-dispatch-flow:FAIL) break ;; esac; \
	done; \
	echo "== pnr-dispatch steps"; cat $(DSP_PNR_DIR)/steps.rpt; \
	[ $$failed -eq 0 ]

# ============================================================================
# Synthesis
# ============================================================================
pnr-dispatch-synth:
	@rm -rf $(DSP_PNR_SYNTH_DIR)
	@mkdir -p $(DSP_PNR_SYNTH_DIR)
	@$(SYNTH) --top $(DSP_PNR_TOP) \
	  $(addprefix --lib ,$(DSP_PNR_LIBS)) \
	  $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	  --sdc $(DSP_PNR_SYNTH_SDC) \
	  --same-polarity \
	  --threads $(DSP_PNR_THREADS) \
	  --stages $(DSP_PNR_SYNTH_DIR)/stages \
	  -o $(DSP_PNR_NETLIST) \
	  -f $(DSP_PNR_FILES) \
	  > $(DSP_PNR_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(DSP_PNR_SYNTH_DIR)/synth.log; echo "pnr-dispatch-synth: synthesis failed"; exit 1; }
	@test -s $(DSP_PNR_NETLIST) || { echo "pnr-dispatch-synth: no netlist"; exit 1; }
	@grep 'FLOW-040' $(DSP_PNR_SYNTH_DIR)/synth.log > $(DSP_PNR_SYNTH_DIR)/estimate.rpt \
	  || { echo "pnr-dispatch-synth: no cell count in the log"; exit 1; }
	@cat $(DSP_PNR_SYNTH_DIR)/estimate.rpt

# ============================================================================
# Place and route under the stock flow
# ============================================================================
# The flow runs in its own folder, because it writes results, reports and
# logs below the current one.
pnr-dispatch-flow:
	@test -s $(DSP_PNR_NETLIST) || { echo "pnr-dispatch-flow: run pnr-dispatch-synth first"; exit 1; }
	@rm -rf $(DSP_PNR_FLOW_DIR)
	@mkdir -p $(DSP_PNR_FLOW_DIR)
	@cd $(DSP_PNR_FLOW_DIR) && /usr/bin/time -v -o usage.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(DSP_PNR_CONFIG)) \
	  OPENROAD_EXE=$(DSP_PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $(DSP_PNR_NETLIST)) \
	  NUM_CORES=$(DSP_PNR_THREADS) \
	  finish > flow.log 2>&1 \
	  || { tail -n 30 flow.log; echo "pnr-dispatch-flow: the flow failed, see $(DSP_PNR_FLOW_DIR)/flow.log"; exit 1; }
	@test -s $(DSP_PNR_ROUTED) || { echo "pnr-dispatch-flow: no routed netlist"; exit 1; }

# ============================================================================
# Equivalence of the routed netlist and the RTL
# ============================================================================
# The checker refuses inputs in its working folder and paths through links,
# so the job runs in the real folder with its inputs one level down. The
# netlist must agree whatever an x of the reference holds (golden_x: free).
pnr-dispatch-eq:
	@test -s $(DSP_PNR_ROUTED) || { echo "pnr-dispatch-eq: no routed netlist"; exit 1; }
	@rm -rf $(DSP_PNR_EQ_DIR)
	@mkdir -p $(DSP_PNR_EQ_DIR)/in
	@$(SYNTH) ref --top $(DSP_PNR_TOP) \
	  $(addprefix --lib ,$(DSP_PNR_LIBS)) \
	  --findings $(DSP_PNR_EQ_DIR)/in/ref.found \
	  -o $(DSP_PNR_EQ_DIR)/in/ref.v \
	  -f $(DSP_PNR_FILES) \
	  > $(DSP_PNR_EQ_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(DSP_PNR_EQ_DIR)/ref.log; echo "pnr-dispatch-eq: no reference"; exit 1; }
	@cp $(DSP_PNR_ROUTED) $(DSP_PNR_EQ_DIR)/in/routed.v
	@cp -r $(DSP_PNR_SYNTH_DIR)/stages $(DSP_PNR_EQ_DIR)/in/stages
	@boxes=""; [ -f $(DSP_PNR_EQ_DIR)/in/ref.v.boxes ] && boxes=", 'in/ref.v.boxes'"; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v'$$boxes]"; \
	  echo "  - ['in/routed.v'$$boxes]"; \
	  echo "verilog_design1_top: '$(DSP_PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(DSP_PNR_TOP)'"; \
	  echo "liberty_files: [$$(echo $(DSP_PNR_LIBS) | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'eq.json'"; \
	  echo "log_file: 'eq.log'"; \
	  echo "budget_wall_s: $(DSP_EQ_WALL)"; \
	  echo "threads: $(DSP_PNR_THREADS)"; \
	} > $(DSP_PNR_EQ_DIR)/job.yaml
	@cd $(DSP_PNR_EQ_DIR) && $(EQCHECK) --config job.yaml > eq.out 2>&1; \
	status=$$?; \
	{ \
	  echo "exit $$status"; \
	  grep 'Verdict' eq.out; \
	  echo "x in the reference:"; \
	  grep '^x ' in/ref.found; \
	} > eq.rpt; \
	cat eq.rpt; \
	if [ $$status -ne 0 ]; then echo "pnr-dispatch-eq: not proved (exit $$status)"; exit 1; fi

# ============================================================================
# Gate level from X
# ============================================================================
$(DSP_GATE_NETLIST): $(DSP_PNR_NETLIST)
	@mkdir -p $(dir $@)
	@sed 's/^module $(DSP_PNR_TOP)\b/module sau_dispatch_netlist/' $< > $@
	@grep -q '^module sau_dispatch_netlist\b' $@ || { echo "pnr-dispatch: no top module in $<"; rm -f $@; exit 1; }

# The netlist leaves reset from unknown state with its control outputs known
pnr-dispatch-gate: $(DSP_GATE_NETLIST)
	@$(SIM_RUN) rtl/sau_dispatch_pkg.sv syn/dispatch/gate/$(DSP_GATE_RESET).sv \
	  $(DSP_GATE_MODELS) $(DSP_GATE_NETLIST) -nospecify --timescale 1ns/1ps \
	  --top $(DSP_GATE_RESET) --seed $(DSP_GATE_SEED) \
	  > $(DSP_PNR_GATE_DIR)/$(DSP_GATE_RESET).log 2>&1; \
	status=$$?; tail -n 3 $(DSP_PNR_GATE_DIR)/$(DSP_GATE_RESET).log; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(DSP_PNR_GATE_DIR)/$(DSP_GATE_RESET).log)

# One top-level test on the netlist behind a stand-in for sau_dispatch. The
# property checkers bind into the launch units, which the flat netlist
# lacks, so their files are left out.
pnr-dispatch-gate-top: $(DSP_GATE_NETLIST)
	@{ \
	  echo rtl/sau_dispatch_pkg.sv; \
	  echo syn/dispatch/gate/sau_dispatch_gate.sv; \
	  grep -v -e '^-f rtl/' -e '^-f dv/formal/' dv/dispatch/files.f; \
	} > $(DSP_GATE_TOP_FILES)
	@$(SIM_RUN) -f $(DSP_GATE_TOP_FILES) $(DSP_GATE_MODELS) $(DSP_GATE_NETLIST) -nospecify \
	  --top tb_dispatch --seed $(DSP_GATE_SEED) +TEST=$(DSP_GATE_TEST) +SEED=$(DSP_GATE_SEED) \
	  > $(DSP_PNR_GATE_DIR)/$(DSP_GATE_TEST).log 2>&1; \
	status=$$?; tail -n 3 $(DSP_PNR_GATE_DIR)/$(DSP_GATE_TEST).log; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(DSP_PNR_GATE_DIR)/$(DSP_GATE_TEST).log)

# ============================================================================
# Layout figures against their targets
# ============================================================================
pnr-dispatch-report:
	@python3 $(DSP_PNR_REPORT) \
	  --reports $(DSP_PNR_REPORTS) \
	  --logs    $(DSP_PNR_LOGS) \
	  --usage   $(DSP_PNR_FLOW_DIR)/usage.txt \
	  --out     $(DSP_PNR_DIR)/layout.rpt
