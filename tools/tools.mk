# ============================================================================
# tools.mk
# Tool commands for simulation, synthesis and sign-off
# ============================================================================

# Simulator of record
SIM          ?= poppy
SIM_RUN      ?= $(SIM) sim

# Synthesis lint and synthesis
SYNTH        ?= gatesyn
SYNTH_LINT   ?= $(SYNTH) lint --rules chip --no-latches

# Place and route, equivalence
PNR          ?= laypnr
EQCHECK      ?= eqcheck

# Design elaboration check: no latch, loop, undriven or multiply driven net.
# $(1) top, $(2) file list, $(3) trusted macro models read but not judged
ELAB_CMD      = $(SYNTH) lint --top $(1) --rules chip --no-latches --portable --ours $(3) -f $(2)

# Simulator of record: compile and run one test
# $(1) file list, $(2) top, $(3) seed, $(4) plusargs
SIM_CMD       = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# Text that the simulator prints with every run-time message; a log without
# it stopped before simulation started
SIM_RUNTIME_MARK = Time: 

# Simulator of record: registers of one module start from random values
# $(1) seed, $(2) module
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)
