# ============================================================================
# dispatch_offer.sby
# Dispatcher proof: offers due and in order
# ============================================================================

[options]
mode prove
depth 1
timeout 600

[engines]
# State held as bit vectors took about a third less solver time.
smtbmc --stbv bitwuzla

[script]
# SYNTHESIS leaves out the design's own concurrent assertions, whose
# implications the proof front end does not take. The invariants make the
# properties inductive in one step. Accelerator 0 alone.
read_slang -DFORMAL -DSYNTHESIS -DDISPATCH_PROVE_OFFERS -DDISPATCH_INVARIANTS -G Lanes=1 --top sau_dispatch_formal sau_dispatch_pkg.sv sau_ram_1r1w.sv sau_dispatch_queue.sv sau_dispatch_launch.sv dispatch_props.sv dispatch_bind.sv dispatch_formal.sv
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
