[tasks]
axil: files prove
axil_reach: files_reach reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 20
reach: expect fail
timeout 900

[engines]
prove: abc pdr
reach: abc bmc3

[script]
files: read_slang -DFORMAL -I rtl --top npa_tfm_axil_formal -f regs_files.f
files_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH -I rtl --top npa_tfm_axil_formal -f regs_files.f
prep -flatten -top npa_tfm_axil_formal
memory_map
opt -full
setundef -anyseq -undriven

[file regs_files.f]
rtl/npa_pkg.sv
rtl/tfm/npa_tfm_pkg.sv
rtl/lib/npa_axil_slave.sv
formal/npa_axil_check.sv
formal/tfm/npa_tfm_regs_req_check.sv
formal/tfm/npa_tfm_axil_formal.sv

[files]
rtl rtl
formal formal
