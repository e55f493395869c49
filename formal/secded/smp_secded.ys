# AIGER model of the harness read before this script. Assertions become
# bad-state outputs and assumptions constraints.
prep -top smp_secded_fv
hierarchy -smtcheck
async2sync
chformal -assume -early
chformal -live -fair -cover -remove
flatten
setundef -undriven -anyseq
opt -full
techmap
opt -fast
simplemap
aigmap
opt_clean
stat
