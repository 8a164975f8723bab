# Deliberate test bug D29 against the register block: equivalence at the
# full configuration, where the counter's accelerator field cannot reach
# num_acc. Run by make mutants once the mutated copy is built and its test
# has passed.
tcl dv/mutants/equiv/D29.tcl
