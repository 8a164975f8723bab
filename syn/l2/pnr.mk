# ============================================================================
# pnr.mk
# Laid-out top of the shared L2
# ============================================================================

PNR_TARGETS += pnr-l2

# The netlist is built against the synthesis constraints, which hold the
# setup uncertainty, and laid out against the layout constraints. The L2
# has no gate-level testbench, so the run has no gate steps.
pnr-l2.top         = sau_l2
pnr-l2.files       = rtl/sau_l2.f
pnr-l2.sdc         = syn/sau_l2.sdc
pnr-l2.config      = syn/l2/config.mk
pnr-l2.macro_libs  = $(SYNTH_MACRO_LIBS_l2)
pnr-l2.macros      = 28
pnr-l2.threads     = 4
pnr-l2.eq_wall     = 7200
pnr-l2.steps       = synth flow report eq
