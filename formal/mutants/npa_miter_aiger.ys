read_rtlil model/model/design_prep.il
opt -full
techmap
setundef -zero
opt -fast
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit miter.aig
