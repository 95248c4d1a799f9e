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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_lawmem_m13_miter -GNCH=16 -GNLAW=32 -F design.f mutant/npa_lawmem_m13.sv miter/npa_lawmem_m13_miter.sv
prep -flatten -top npa_lawmem_m13_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
