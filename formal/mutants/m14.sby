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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_lawmem_m14 --top npa_lawmem_miter -GNCH=16 -GNLAW=32 --blackboxed-module npa_ram_1rw --blackboxed-module npa_ram_1r1w -F design.f mutant/npa_lawmem_m14.sv miter/npa_lawmem_miter.sv
prep -memx -flatten -top npa_lawmem_miter
delete t:npa_ram_1rw t:npa_ram_1r1w
select -assert-none t:npa_ram_*
connect -set u_mutant.knot_rdata u_original.knot_rdata
connect -set u_mutant.txap_rdata u_original.txap_rdata
connect -set u_mutant.hdr_rdata u_original.hdr_rdata
connect -set u_mutant.seq_rdata u_original.seq_rdata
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
