# Deliberate test bug M20 against the drain unit: equivalence at the
# cluster configuration. Run by make mutants once the mutated copy is built
# and its test has passed.
tcl dv/mutants/equiv/M20.tcl
