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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_adder_tree_m20_miter -GN=16 -GW_IN=11 -GW_OUT=15 -F design.f mutant/npa_adder_tree_m20.sv miter/npa_adder_tree_m20_miter.sv
prep -memx -flatten -top npa_adder_tree_m20_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
