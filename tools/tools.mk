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
