# Deliberate test bug M20 against the drain unit: equivalence at the
# cluster configuration. Run by make mutant-equiv after make mutants has
# built the mutated copy.
read_slang rtl/sau_pkg.sv rtl/sau_drain.sv --top sau_drain
prep -top sau_drain
rename sau_drain gold
design -stash gold
read_slang build/mutants/M20/rtl/sau_pkg.sv build/mutants/M20/rtl/sau_drain.sv --top sau_drain
prep -top sau_drain
rename sau_drain gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
