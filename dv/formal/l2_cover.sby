# ============================================================================
# l2_cover.sby
# Reachability of L2 bank fills, evictions and properties
# ============================================================================

[options]
mode cover
depth 30
timeout 600

[engines]
smtbmc yices

[script]
# Registers without a reset start at zero, as in the bounded checks.
read_slang -DFORMAL -DSYNTHESIS -DL2_COVER --top sau_l2_bank_formal sau_pkg.sv sau_l2_pkg.sv sau_ram_1rw.sv sau_ram_1r1w.sv sau_atomic_alu.sv sau_l2_tag.sv sau_l2_track.sv sau_l2_data.sv sau_l2_bank.sv l2_bank_props.sv l2_bind.sv l2_bank_formal.sv
prep -top sau_l2_bank_formal
memory_map
setundef -init -zero
opt -fast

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
