[tasks]
induction

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_post_tcg_m01_miter -GCLK_PER_SAMPLE=2 rtl/npa_pkg.sv rtl/npa_post_tcg.sv miter/npa_m01_pkg.sv miter/npa_post_tcg_m01_miter.sv
prep -memx -flatten -top npa_post_tcg_m01_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
