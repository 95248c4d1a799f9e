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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_gate_unit_m27_miter -F design.f mutant/npa_gate_unit_m27.sv miter/npa_gate_unit_m27_miter.sv
prep -memx -flatten -top npa_gate_unit_m27_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
