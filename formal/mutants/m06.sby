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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_seq_m06_miter -GNCH=16 -GNBEAM=2 -GCLK_PER_SAMPLE=2 -GNLAW=32 -F design.f mutant/npa_seq_m06.sv miter/npa_seq_m06_miter.sv
prep -memx -flatten -top npa_seq_m06_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
