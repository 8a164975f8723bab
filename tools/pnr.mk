# ============================================================================
# pnr.mk
# Synthesis, layout, equivalence and gate level of every laid-out top
# ============================================================================

# ============================================================================
# Tops
# ============================================================================
# Each syn/*/pnr.mk adds its targets to PNR_TARGETS and gives every target T
# its settings as T.top, T.files, T.sdc, T.config and so on, which the layout
# datasheet lists in its section 4. Steps run as T-synth, T-flow and the like
# into $(BUILD)/T.
PNR_TARGETS :=
include $(sort $(wildcard syn/*/pnr.mk))

PNR_EXE        ?= $(shell command -v $(PNR))
PNR_GATE_SEED  ?= 1

# Command-line overrides for every target: PNR_THREADS, PNR_STEPS,
# PNR_GATE_TEST, EQ_GOLDEN_X
EQ_GOLDEN_X    ?= free

pnr_dir         = $(or $(BUILD),build)/$(1)
pnr_threads     = $(or $(PNR_THREADS),$($(1).threads),4)
pnr_steps       = $(or $(PNR_STEPS),$($(1).steps),synth flow eq report)
pnr_libs        = $(strip $(SYNTH_CELL_LIBS) $($(1).macro_libs))
pnr_netlist     = $(call pnr_dir,$(1))/synth/$($(1).top).v
pnr_flow        = $(call pnr_dir,$(1))/flow
pnr_results     = $(call pnr_flow,$(1))/results/asap7/$($(1).top)/base
pnr_reports     = $(call pnr_flow,$(1))/reports/asap7/$($(1).top)/base
pnr_logs        = $(call pnr_flow,$(1))/logs/asap7/$($(1).top)/base
pnr_routed      = $(call pnr_results,$(1))/6_final.v
pnr_eq          = $(call pnr_dir,$(1))/eq
pnr_gate        = $(call pnr_dir,$(1))/gate
pnr_gate_top    = $(or $($(1).netlist_top),$($(1).top))
pnr_gate_test   = $(or $(PNR_GATE_TEST),$($(1).test))

# ASAP7 cell models for gate-level runs
PNR_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELL_MODELS    = $(wildcard $(PNR_CELL_MODEL_DIR)/*RVT*.v) $(PNR_CELL_MODEL_DIR)/empty.v

PNR_STEP_NAMES  = synth flow eq gate gate-top report

.PHONY: $(PNR_TARGETS) \
        $(foreach step,$(PNR_STEP_NAMES),$(addsuffix -$(step),$(PNR_TARGETS)))

# ============================================================================
# Whole sign-off run
# ============================================================================
# A failed step stops the run only where later steps need its output
# (synthesis, layout), so one run shows every figure it can. The target
# fails if any step did.
$(PNR_TARGETS):
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE)"   || { echo "$@: $(PNR) is not on PATH"; exit 1; }
	@test -n "$($@.top)"    || { echo "$@: no top in syn/*/pnr.mk"; exit 1; }
	@mkdir -p $(call pnr_dir,$@)
	@rm -f $(call pnr_dir,$@)/steps.rpt
	@failed=0; \
	for step in $(call pnr_steps,$@); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $@-$$step; then result=pass; \
	  else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-24s %-5s %6d s\n' $@-$$step $$result $$(( $$(date +%s) - start )) >> $(call pnr_dir,$@)/steps.rpt; \
	  case "$$step:$$result" in synth:FAIL|flow:FAIL) break ;; esac; \
	done; \
	echo "== $@ steps"; cat $(call pnr_dir,$@)/steps.rpt; \
	[ $$failed -eq 0 ]

# ============================================================================
# Synthesis
# ============================================================================
$(addsuffix -synth,$(PNR_TARGETS)): %-synth:
	@rm -rf $(call pnr_dir,$*)/synth
	@mkdir -p $(call pnr_dir,$*)/synth
	@$(SYNTH) --top $($*.top) \
	  $(addprefix --lib ,$(call pnr_libs,$*)) \
	  $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') \
	  --sdc $($*.sdc) \
	  --same-polarity \
	  --threads $(call pnr_threads,$*) \
	  --stages $(call pnr_dir,$*)/synth/stages \
	  -o $(call pnr_netlist,$*) \
	  -f $($*.files) \
	  > $(call pnr_dir,$*)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(call pnr_dir,$*)/synth/synth.log; echo "$@: synthesis failed"; exit 1; }
	@test -s $(call pnr_netlist,$*) || { echo "$@: no netlist"; exit 1; }
	@grep 'FLOW-040' $(call pnr_dir,$*)/synth/synth.log > $(call pnr_dir,$*)/synth/estimate.rpt \
	  || { echo "$@: no cell count in the log"; exit 1; }
	@cat $(call pnr_dir,$*)/synth/estimate.rpt

# ============================================================================
# Place and route under the stock flow
# ============================================================================
# The flow runs in its own folder, because it writes results, reports and
# logs below the current one.
$(addsuffix -flow,$(PNR_TARGETS)): %-flow:
	@test -s $(call pnr_netlist,$*) || { echo "$@: run $*-synth first"; exit 1; }
	@rm -rf $(call pnr_flow,$*)
	@mkdir -p $(call pnr_flow,$*)
	@cd $(call pnr_flow,$*) && /usr/bin/time -v -o usage.txt \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $($*.config)) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_netlist,$*)) \
	  NUM_CORES=$(call pnr_threads,$*) \
	  finish > flow.log 2>&1 \
	  || { tail -n 30 flow.log; echo "$@: the flow failed, see $(call pnr_flow,$*)/flow.log"; exit 1; }
	@test -s $(call pnr_routed,$*) || { echo "$@: no routed netlist"; exit 1; }

# ============================================================================
# Equivalence of the routed netlist and the RTL
# ============================================================================
# The checker refuses inputs in its working folder and paths through links,
# so the job runs in the real folder with its inputs one level down. Macros
# are compared at their pins. The netlist must agree whatever an x of the
# reference holds (golden_x: free), and the reference findings list any x.
$(addsuffix -eq,$(PNR_TARGETS)): %-eq:
	@test -s $(call pnr_routed,$*) || { echo "$@: no routed netlist"; exit 1; }
	@rm -rf $(call pnr_eq,$*)
	@mkdir -p $(call pnr_eq,$*)/in
	@$(SYNTH) ref --top $($*.top) \
	  $(addprefix --lib ,$(call pnr_libs,$*)) \
	  --findings $(call pnr_eq,$*)/in/ref.found \
	  -o $(call pnr_eq,$*)/in/ref.v \
	  -f $($*.files) \
	  > $(call pnr_eq,$*)/ref.log 2>&1 \
	  || { tail -n 20 $(call pnr_eq,$*)/ref.log; echo "$@: no reference"; exit 1; }
	@cp $(call pnr_routed,$*) $(call pnr_eq,$*)/in/routed.v
	@cp -r $(call pnr_dir,$*)/synth/stages $(call pnr_eq,$*)/in/stages
	@boxes=""; [ -f $(call pnr_eq,$*)/in/ref.v.boxes ] && boxes=", 'in/ref.v.boxes'"; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v'$$boxes]"; \
	  echo "  - ['in/routed.v'$$boxes]"; \
	  echo "verilog_design1_top: '$($*.top)'"; \
	  echo "verilog_design2_top: '$($*.top)'"; \
	  echo "liberty_files: [$$(echo $(call pnr_libs,$*) | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'eq.json'"; \
	  echo "log_file: 'eq.log'"; \
	  echo "budget_wall_s: $(or $($*.eq_wall),3600)"; \
	  echo "threads: $(call pnr_threads,$*)"; \
	} > $(call pnr_eq,$*)/job.yaml
	@cd $(call pnr_eq,$*) && /usr/bin/time -v -o usage.txt $(EQCHECK) --config job.yaml > eq.out 2>&1; \
	status=$$?; \
	{ \
	  echo "exit $$status"; \
	  grep 'Verdict' eq.out; \
	  grep -h -e 'Elapsed (wall clock)' -e 'Maximum resident' usage.txt; \
	  echo "x in the reference:"; \
	  grep '^x ' in/ref.found; \
	} > eq.rpt; \
	cat eq.rpt; \
	if [ $$status -ne 0 ]; then echo "$@: not proved (exit $$status)"; exit 1; fi

# ============================================================================
# Gate level from X
# ============================================================================
# Netlist copy with its top renamed where a stand-in takes the RTL's name
define pnr_gate_netlist
	@test -s $(call pnr_netlist,$*) || { echo "$@: run $*-synth first"; exit 1; }
	@mkdir -p $(call pnr_gate,$*)
	@sed 's/^module $($*.top)\b/module $(call pnr_gate_top,$*)/' $(call pnr_netlist,$*) \
	  > $(call pnr_gate,$*)/netlist.v
	@grep -q '^module $(call pnr_gate_top,$*)\b' $(call pnr_gate,$*)/netlist.v \
	  || { echo "$@: no top module in $(call pnr_netlist,$*)"; exit 1; }
endef

# The netlist leaves reset from unknown state with its control outputs known
$(addsuffix -gate,$(PNR_TARGETS)): %-gate:
	@test -n "$($*.reset_top)" || { echo "$@: $* has no gate-level reset test"; exit 1; }
	$(pnr_gate_netlist)
	@$(SIM_RUN) -f $($*.reset_files) $(PNR_CELL_MODELS) $(call pnr_gate,$*)/netlist.v \
	  -nospecify --timescale 1ns/1ps \
	  --top $($*.reset_top) --seed $(PNR_GATE_SEED) \
	  > $(call pnr_gate,$*)/$($*.reset_top).log 2>&1; \
	status=$$?; tail -n 3 $(call pnr_gate,$*)/$($*.reset_top).log; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(call pnr_gate,$*)/$($*.reset_top).log)

# ============================================================================
# Top-level test on the netlist
# ============================================================================
# The testbench runs with the netlist behind a stand-in for the RTL top.
# Checkers that bind into units of the RTL are left out with its files.
$(addsuffix -gate-top,$(PNR_TARGETS)): %-gate-top:
	@test -n "$($*.testbench_top)" || { echo "$@: $* has no gate-level top test"; exit 1; }
	$(pnr_gate_netlist)
	@{ \
	  for file in $($*.stand_in); do echo $$file; done; \
	  grep -v -e '^-f rtl/' -e '^dv/formal/' -e '^-f dv/formal/' $($*.testbench); \
	} > $(call pnr_gate,$*)/testbench_files.f
	@$(SIM_RUN) -f $(call pnr_gate,$*)/testbench_files.f $(PNR_CELL_MODELS) $(call pnr_gate,$*)/netlist.v \
	  -nospecify --top $($*.testbench_top) --seed $(PNR_GATE_SEED) $($*.test_args) \
	  +TEST=$(call pnr_gate_test,$*) +SEED=$(PNR_GATE_SEED) \
	  > $(call pnr_gate,$*)/$(call pnr_gate_test,$*).log 2>&1; \
	status=$$?; tail -n 3 $(call pnr_gate,$*)/$(call pnr_gate_test,$*).log; \
	[ $$status -eq 0 ] && $(call RESULT_OK,$(call pnr_gate,$*)/$(call pnr_gate_test,$*).log)

# ============================================================================
# Layout figures against their targets
# ============================================================================
$(addsuffix -report,$(PNR_TARGETS)): %-report:
	@python3 syn/layout/layout_report.py \
	  --reports    $(call pnr_reports,$*) \
	  --logs       $(call pnr_logs,$*) \
	  --results    $(call pnr_results,$*) \
	  --usage      $(call pnr_flow,$*)/usage.txt \
	  --macros     $(or $($*.macros),0) \
	  --cell-limit $(or $($*.cell_limit),0) \
	  --out        $(call pnr_dir,$*)/layout.rpt
