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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_OUT_MUTANT=npa_tfm_out_m18 --top npa_tfm_seq_out_miter --blackboxed-module npa_ram_1r1w -F design.f mutant/npa_tfm_out_m18.sv miter/npa_tfm_seq_out_miter.sv
prep -memx -flatten -top npa_tfm_seq_out_miter
delete t:npa_ram_1r1w
select -assert-none t:npa_ram_*
connect -set u_mutant_out.u_fifo.g_ram.ram_rdata u_original_out.u_fifo.g_ram.ram_rdata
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
