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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_tfm_capture_m20 --top npa_tfm_capture_miter --blackboxed-module npa_tfm_capture_lane -F design.f mutant/npa_tfm_capture_m20.sv miter/npa_tfm_capture_miter.sv
prep -memx -flatten -top npa_tfm_capture_miter
delete t:npa_tfm_capture_lane
select -assert-none t:npa_tfm_capture_lane
connect -set u_mutant.win_o u_original.win_o
setundef -undriven -anyseq
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
