# ============================================================================
# l2_drain_cover.sby
# Reachability of drain acknowledgments
# ============================================================================

[options]
mode cover
depth 16
timeout 360

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DL2_COVER --top sau_l2_drain_formal sau_l2_pkg.sv sau_l2_drain.sv l2_drain_props.sv l2_drain_bind.sv l2_drain_formal.sv
prep -top sau_l2_drain_formal

[files]
rtl/sau_l2_pkg.sv
rtl/sau_l2_drain.sv
dv/formal/l2_drain_props.sv
dv/formal/l2_drain_bind.sv
dv/formal/l2_drain_formal.sv
