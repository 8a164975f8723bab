# ============================================================================
# dispatch_reset.sby
# Dispatcher proof: no offer in reset or after a fault
# ============================================================================

[options]
mode prove
depth 2
timeout 360

[engines]
smtbmc yices

[script]
# SYNTHESIS leaves out the design's own concurrent assertions, whose
# implications the proof front end does not take.
read_slang -DFORMAL -DSYNTHESIS -DDISPATCH_PROVE_RESET -G Lanes=2 --top sau_dispatch_formal sau_dispatch_pkg.sv sau_ram_1r1w.sv sau_dispatch_queue.sv sau_dispatch_launch.sv dispatch_props.sv dispatch_bind.sv dispatch_formal.sv
prep -top sau_dispatch_formal
memory_map
opt -fast

[files]
rtl/sau_dispatch_pkg.sv
rtl/sau_ram_1r1w.sv
rtl/sau_dispatch_queue.sv
rtl/sau_dispatch_launch.sv
dv/formal/dispatch_props.sv
dv/formal/dispatch_bind.sv
dv/formal/dispatch_formal.sv
