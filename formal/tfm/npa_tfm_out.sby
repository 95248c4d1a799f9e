[tasks]
beats1: files_b1 prove
beats3: files_b3 prove
beats3_reach: files_b3_reach reach
beats3_close: files_b3_close reach
beats3_whole: files_b3_whole reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 40
reach: expect fail
timeout 900

[engines]
prove: abc pdr
reach: abc bmc3

[script]
exec -- sed -e 's/OutFifoDepth = 512/OutFifoDepth = 2/' rtl/tfm/npa_tfm_pkg.sv > npa_tfm_pkg_small.sv
files_b1: read_slang -DFORMAL -I rtl --top npa_tfm_out_formal -GFRAME_BEATS=1 -f out_files.f
files_b3: read_slang -DFORMAL -I rtl --top npa_tfm_out_formal -GFRAME_BEATS=3 -f out_files.f
files_b3_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH -I rtl --top npa_tfm_out_formal -GFRAME_BEATS=3 -f out_files.f
files_b3_close: read_slang -DFORMAL -DNPA_FORMAL_REACH_CLOSE -I rtl --top npa_tfm_out_formal -GFRAME_BEATS=3 -f out_files.f
files_b3_whole: read_slang -DFORMAL -DNPA_FORMAL_REACH_WHOLE -I rtl --top npa_tfm_out_formal -GFRAME_BEATS=3 -f out_files.f
prep -flatten -top npa_tfm_out_formal
memory_map
opt -full
setundef -anyseq -undriven

[file out_files.f]
npa_tfm_pkg_small.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_fifo.sv
formal/tfm/npa_tfm_out_stubs.sv
rtl/tfm/npa_tfm_out.sv
formal/tfm/npa_tfm_img_check.sv
formal/tfm/npa_tfm_out_formal.sv

[files]
rtl rtl
formal formal
