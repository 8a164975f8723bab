# ============================================================================
# dispatch_cover.sby
# Reachability of the dispatcher property antecedents
# ============================================================================

[options]
mode cover
depth 11
timeout 360

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DDISPATCH_COVER -G Lanes=1 --top sau_dispatch_formal sau_dispatch_pkg.sv sau_ram_1r1w.sv sau_dispatch_queue.sv sau_dispatch_launch.sv dispatch_props.sv dispatch_bind.sv dispatch_formal.sv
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
