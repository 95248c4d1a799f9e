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
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_MUTANT=npa_tfm_capture_lane_m29 --top npa_tfm_capture_lane_miter --blackboxed-module npa_ram_1rw -F design.f mutant/npa_tfm_capture_lane_m29.sv miter/npa_tfm_capture_lane_miter.sv
prep -memx -flatten -top npa_tfm_capture_lane_miter
delete t:npa_ram_1rw
select -assert-none t:npa_ram_*
connect -set u_mutant.bank_data u_original.bank_data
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
