# ============================================================================
# pnr.mk
# Laid-out tops of the cluster build
# ============================================================================

PNR_TARGETS += pnr pnr-full

# ============================================================================
# Layout size
# ============================================================================
pnr.top              = sau_cluster_layout
pnr.files            = syn/layout/files.f
pnr.sdc              = syn/layout/sau_cluster_layout.sdc
pnr.config           = syn/layout/config.mk
pnr.macro_libs       = $(SYNTH_MACRO_LIBS)
pnr.macros           = 2
pnr.threads          = 3
pnr.eq_wall          = 3600
pnr.steps            = synth gate gate-top flow eq report

# The lock-invariant checker binds into the lock banks, which the flat
# netlist lacks, so the cluster test runs without it.
pnr.reset_files      = syn/layout/gate/files.f
pnr.reset_top        = tb_layout_reset
pnr.stand_in         = rtl/sau_pkg.sv syn/layout/gate/sau_cluster_gate.sv
pnr.testbench        = dv/tb/files.f
pnr.testbench_top    = tb_cluster
pnr.test             = smoke_atomic
pnr.test_args        = +define+SAU_TB_CFG=SauLayoutCfg

# ============================================================================
# Full size
# ============================================================================
# The routed netlist is checked as a whole, which has taken from 20 to 43
# minutes and up to 8.5 GiB, so the check gets a longer budget. The report
# comes ahead of the check, so the layout figures show without waiting.
pnr-full.top         = sau_cluster
pnr-full.files       = rtl/sau_cluster.f
pnr-full.sdc         = syn/layout/sau_cluster.sdc
pnr-full.config      = syn/layout/config_full.mk
pnr-full.macro_libs  = $(SYNTH_MACRO_LIBS)
pnr-full.macros      = 32
pnr-full.threads     = 6
pnr-full.eq_wall     = 7200
pnr-full.steps       = synth flow report eq
