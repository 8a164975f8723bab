# ============================================================================
# lock_tickets.sby
# Lock bank proof: tickets served or canceled once
# ============================================================================

[options]
mode prove
depth 3
timeout 360

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the design's own concurrent assertions, whose
# implications the proof front end does not take.
read_slang -DFORMAL -DSYNTHESIS -DSAU_INVARIANTS -DSAU_PROVE_TICKETS --top sau_lock_formal sau_pkg.sv sau_waiter.sv sau_lock_bank.sv sau_lock_props.sv sau_lock_bind.sv sau_lock_formal.sv
prep -top sau_lock_formal

[files]
rtl/sau_pkg.sv
rtl/sau_waiter.sv
rtl/sau_lock_bank.sv
dv/formal/sau_lock_props.sv
dv/formal/sau_lock_bind.sv
dv/formal/sau_lock_formal.sv
