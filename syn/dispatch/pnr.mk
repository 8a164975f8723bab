# ============================================================================
# pnr.mk
# Laid-out top of the job dispatcher
# ============================================================================

PNR_TARGETS += pnr-dispatch

# The netlist is built against the synthesis constraints, which hold the
# setup uncertainty, and laid out against the layout constraints.
pnr-dispatch.top           = sau_dispatch
pnr-dispatch.files         = rtl/sau_dispatch.f
pnr-dispatch.sdc           = syn/sau_dispatch.sdc
pnr-dispatch.config        = syn/dispatch/config.mk
pnr-dispatch.threads       = 4
pnr-dispatch.eq_wall       = 3600
pnr-dispatch.steps         = synth gate gate-top flow eq report

# The netlist's top is renamed, so a stand-in with the RTL's parameters can
# take the name sau_dispatch under the top-level testbench. The property
# checkers bind into the launch units, which the flat netlist lacks.
pnr-dispatch.netlist_top   = sau_dispatch_netlist
pnr-dispatch.reset_files   = syn/dispatch/gate/files.f
pnr-dispatch.reset_top     = tb_dispatch_reset
pnr-dispatch.stand_in      = rtl/sau_dispatch_pkg.sv syn/dispatch/gate/sau_dispatch_gate.sv
pnr-dispatch.testbench     = dv/dispatch/files.f
pnr-dispatch.testbench_top = tb_dispatch
pnr-dispatch.test          = dsp_smoke
