# Deliberate test bug D08 against the queue: equivalence at the full
# configuration, where the last entry but one never pulls from two places
# behind it. Run by make mutants once the mutated copy is built and its test
# has passed.
tcl dv/mutants/equiv/D08.tcl
