# ============================================================================
# pnr.mk
# Laid-out fabric interface of the fabric build
# ============================================================================

PNR_TARGETS += pnr-fabric

# The fabric interface is laid out alone at the fabric build's size. The
# core behind it is the cluster build's, which pnr-full lays out.
pnr-fabric.top       = sau_fabric_if
pnr-fabric.files     = syn/fabric/files.f
pnr-fabric.sdc       = syn/fabric/sau_fabric_if.sdc
pnr-fabric.config    = syn/fabric/config.mk
pnr-fabric.threads   = 6
pnr-fabric.eq_wall   = 3600
pnr-fabric.steps     = synth flow report eq
