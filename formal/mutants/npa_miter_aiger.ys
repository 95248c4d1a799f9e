read_rtlil model/model/design_prep.il
opt -full
techmap
opt -fast
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit miter.aig
