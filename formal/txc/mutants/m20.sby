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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_txc_chan_m20 --top npa_txc_chan_miter --blackboxed-module npa_ram_1rw -F design.f mutant/npa_txc_chan_m20.sv miter/npa_txc_chan_miter.sv
prep -memx -flatten -top npa_txc_chan_miter
delete t:npa_ram_1rw
select -assert-none t:npa_ram_*
connect -set u_mutant.ram_rdata u_original.ram_rdata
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
