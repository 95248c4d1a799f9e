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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_txc_lawmem_m18 --top npa_txc_lawport_m18_miter --blackboxed-module npa_ram_1rw --blackboxed-module npa_ram_1r1w -F design.f mutant/npa_txc_lawmem_m18.sv miter/npa_txc_lawport_m18_miter.sv
prep -memx -flatten -top npa_txc_lawport_m18_miter
delete t:npa_ram_1rw t:npa_ram_1r1w
select -assert-none t:npa_ram_*
connect -set u_original_law.bank_rdata original_bank_rdata
connect -set u_mutant_law.bank_rdata mutant_bank_rdata
connect -set u_mutant_regs.u_mem.table_rdata u_original_regs.u_mem.table_rdata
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
