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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_regs_shadow_m01_miter -GNCH=16 -GCLK_PER_SAMPLE=2 -F design.f miter/npa_m01_pkg.sv mutant/npa_regs_shadow_m01.sv miter/npa_regs_shadow_m01_miter.sv
prep -memx -flatten -top npa_regs_shadow_m01_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
