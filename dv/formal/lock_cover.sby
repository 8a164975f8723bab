# ============================================================================
# lock_cover.sby
# Reachability of every property antecedent
# ============================================================================

[options]
mode cover
depth 16
timeout 360

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DSAU_COVER --top sau_lock_formal sau_pkg.sv sau_waiter.sv sau_lock_bank.sv sau_lock_props.sv sau_lock_bind.sv sau_lock_formal.sv
prep -top sau_lock_formal

[files]
rtl/sau_pkg.sv
rtl/sau_waiter.sv
rtl/sau_lock_bank.sv
dv/formal/sau_lock_props.sv
dv/formal/sau_lock_bind.sv
dv/formal/sau_lock_formal.sv
