read_rtlil model/model/design_prep.il
select -assert-min 1 t:$assert
opt -full
techmap
setundef -zero
opt -fast
dffunmap
aigmap
opt_clean
write_aiger -I -zinit miter.aig
