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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_post_out_m25_miter -GNBEAM=2 -F design.f mutant/npa_post_out_m25.sv miter/npa_post_out_m25_miter.sv
prep -flatten -top npa_post_out_m25_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
