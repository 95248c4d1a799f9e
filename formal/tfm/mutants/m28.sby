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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_tfm_sum_lane_m28 --top npa_tfm_sum_lane_miter -F design.f mutant/npa_tfm_sum_lane_m28.sv miter/npa_tfm_sum_lane_miter.sv
prep -memx -flatten -top npa_tfm_sum_lane_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
