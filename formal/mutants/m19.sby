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
read_slang -DFORMAL -Wno-index-oob -I rtl --top npa_dgen_m19_miter -GNCH=16 -GNBEAM=1 -GDLY_DEPTH=256 -GNLAW=32 rtl/npa_pkg.sv rtl/npa_dgen.sv mutant/npa_dgen_m19.sv miter/npa_dgen_lane_m19_cut.sv miter/npa_dgen_m19_miter.sv
prep -memx -flatten -top npa_dgen_m19_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
