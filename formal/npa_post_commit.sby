[tasks]
beam1: files_b1
beam2: files_b2
beam1_reach: files_b1_reach reach

[options]
mode bmc
depth 64
reach: expect fail
timeout 900

[engines]
abc bmc3

[script]
exec -- sed -e 's/OutFifoDepth = 2048/OutFifoDepth = 2/' rtl/npa_pkg.sv > npa_pkg_small.sv
files_b1: read_slang -DFORMAL -I rtl --top npa_post_formal -GNBEAM=1 -GCOMMIT=1 -f post_files.f
files_b2: read_slang -DFORMAL -I rtl --top npa_post_formal -GNBEAM=2 -GCOMMIT=1 -f post_files.f
files_b1_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH -I rtl --top npa_post_formal -GNBEAM=1 -GCOMMIT=1 -f post_files.f
hierarchy -top npa_post_formal
prep -flatten -top npa_post_formal
memory_map
opt -full
setundef -anyseq -undriven

[files]
rtl rtl
formal/npa_post_stubs.sv
formal/npa_rec_check.sv
formal/npa_tcg_frame_check.sv
formal/npa_post_formal.sv

[file post_files.f]
npa_pkg_small.sv
rtl/npa_recip_pkg.sv
rtl/npa_hilbert_pkg.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_fifo.sv
npa_post_stubs.sv
rtl/npa_post_tcg.sv
rtl/npa_post_out.sv
rtl/npa_post.sv
npa_rec_check.sv
npa_tcg_frame_check.sv
npa_post_formal.sv
