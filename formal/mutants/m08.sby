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
read_slang -DFORMAL -DNPA_MUTANT=npa_regs_shadow_m08 -Wno-index-oob -I rtl --top npa_regs_shadow_miter -GNCH=16 -GCLK_PER_SAMPLE=2 -F design.f mutant/npa_regs_shadow_m08.sv miter/npa_regs_shadow_miter.sv
prep -memx -flatten -top npa_regs_shadow_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
