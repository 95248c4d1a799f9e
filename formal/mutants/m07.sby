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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_regs_m07_miter -GNCH=16 -GNBEAM=2 -GCLK_PER_SAMPLE=2 -GADC_W=12 -GDLY_DEPTH=256 -GNLAW=32 -F design.f mutant/npa_regs_m07.sv miter/npa_regs_m07_miter.sv
prep -flatten -top npa_regs_m07_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
