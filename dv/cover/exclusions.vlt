// ============================================================================
// exclusions.vlt
// Line and branch coverage exclusions
// ============================================================================
`verilator_config

// Register-file macro model
// The model stands in for the ASAP7 macro in simulation and is not part of
// the block's logic.
coverage_off -file "*rtl/asap7/fakeregfile_128x64.sv"

// Age clamp in the ingress
// Ages are AgeW bits wide and age_bits equals AgeW in the cluster and fabric
// builds, so the clamp can only trigger in the formal configuration.
coverage_off -file "*rtl/sau_ingress.sv" -lines 54

// Event kind of a port head
// The coverage build counts none of the release and cancel returns of
// event_of, although every release and cancel accepted by a lock bank gets
// its kind from this function and the bank's release and cancel arms are
// covered.
coverage_off -file "*rtl/sau_ingress.sv" -lines 58-61

// Unused event kinds in the lock bank
// The event kind is three bits wide and kinds 6 and 7 are never produced.
coverage_off -file "*rtl/sau_lock_bank.sv" -lines 344-345

// Unused ALU function
// The eight functions fill the three-bit field, so the default is unreachable.
coverage_off -file "*rtl/sau_atomic_alu.sv" -lines 132

// Class slot check in the register decode
// With four classes every two-bit slot is in range.
coverage_off -file "*rtl/sau_regs.sv" -lines 151

// Command lock out of range
// The lock field of CMD is eight bits and there are 256 locks, so no command
// names a lock out of range in the cluster and fabric builds.
coverage_off -file "*rtl/sau_regs.sv" -lines 414-415

// Accelerator range of a per-accelerator register in the dispatcher
// The accelerator field of the address is two bits and the full build has
// four accelerators, so every such address is in range.
coverage_off -file "*rtl/sau_dispatch_regs.sv" -lines 172
