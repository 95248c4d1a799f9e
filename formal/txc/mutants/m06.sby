[tasks]
model
trace

[options]
model: mode prep
trace: mode bmc
trace: depth 24

[engines]
trace: smtbmc yices

[script]
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_txc_regs_mem_m06 --top npa_txc_regs_mem_miter -GNCH=16 -GDAC_W=12 -GWAVE_DEPTH=256 -GNLAW=32 -F design.f mutant/npa_txc_regs_mem_m06.sv miter/npa_txc_regs_mem_miter.sv
prep -memx -flatten -top npa_txc_regs_mem_miter
delete w:*.u_table.g_flops.rdata_q %ci1 w:* %d
opt_clean
select -assert-none t:$mem_v2
connect -set u_mutant.table_rdata u_original.table_rdata
setundef -undriven -anyseq
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
