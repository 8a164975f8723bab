# ============================================================================
# l2_order.sby
# L2 bank check: per-port order on a line
# ============================================================================

[options]
mode bmc
depth 24
timeout 600

[engines]
abc bmc3

[script]
# SYNTHESIS leaves out the design's own concurrent assertions. Registers
# without a reset start at zero, which cut the solver time at this depth
# several times over; the valid bits keep the design from reading them.
# The bit-level engine takes no undefined bits, so they are left free.
read_slang -DFORMAL -DSYNTHESIS -DL2_PROVE_ORDER --top sau_l2_bank_formal sau_pkg.sv sau_l2_pkg.sv sau_ram_1rw.sv sau_ram_1r1w.sv sau_atomic_alu.sv sau_l2_tag.sv sau_l2_track.sv sau_l2_data.sv sau_l2_bank.sv l2_bank_props.sv l2_bind.sv l2_bank_formal.sv
prep -top sau_l2_bank_formal
memory_map
setundef -init -zero
opt -fast
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/sau_pkg.sv
rtl/sau_l2_pkg.sv
rtl/sau_ram_1rw.sv
rtl/sau_ram_1r1w.sv
rtl/sau_atomic_alu.sv
rtl/sau_l2_tag.sv
rtl/sau_l2_track.sv
rtl/sau_l2_data.sv
rtl/sau_l2_bank.sv
dv/formal/l2_bank_props.sv
dv/formal/l2_bind.sv
dv/formal/l2_bank_formal.sv
