# ============================================================================
# l2_drain.sby
# L2 drain proof: acknowledged only with its epoch empty
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top sau_l2_drain_formal sau_l2_pkg.sv sau_l2_drain.sv l2_drain_props.sv l2_drain_bind.sv l2_drain_formal.sv
prep -top sau_l2_drain_formal

[files]
rtl/sau_l2_pkg.sv
rtl/sau_l2_drain.sv
dv/formal/l2_drain_props.sv
dv/formal/l2_drain_bind.sv
dv/formal/l2_drain_formal.sv
