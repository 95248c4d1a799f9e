[tasks]
beam1_frame: files_b1_frame depth_frame
beam1_account: files_b1_account depth_account
beam2_frame: files_b2_frame depth_frame2
beam2_account: files_b2_account depth_account2
beam1_reach: files_b1_reach depth_reach reach
beam2_reach: files_b2_reach depth_reach reach
beam1_trunc: files_b1_trunc depth_reach reach
beam1_lost: files_b1_lost depth_reach reach

[options]
mode bmc
depth_frame: depth 36
depth_account: depth 32
depth_frame2: depth 32
depth_account2: depth 28
depth_reach: depth 32
reach: expect fail
timeout 900

[engines]
abc bmc3

[script]
exec -- sed -e 's/OutFifoDepth = 2048/OutFifoDepth = 2/' rtl/npa_pkg.sv > npa_pkg_small.sv
files_b1_frame: read_slang -DFORMAL -DNPA_FORMAL_FRAME --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=1 -f post_files.f
files_b1_account: read_slang -DFORMAL -DNPA_FORMAL_ACCOUNT --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=1 -f post_files.f
files_b2_frame: read_slang -DFORMAL -DNPA_FORMAL_FRAME --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=2 -f post_files.f
files_b2_account: read_slang -DFORMAL -DNPA_FORMAL_ACCOUNT --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=2 -f post_files.f
files_b1_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=1 -f post_files.f
files_b2_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=2 -f post_files.f
files_b1_trunc: read_slang -DFORMAL -DNPA_FORMAL_REACH_TRUNC --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=1 -f post_files.f
files_b1_lost: read_slang -DFORMAL -DNPA_FORMAL_REACH_LOST --best-effort-hierarchy -I rtl --top npa_post_formal -GNBEAM=1 -f post_files.f
hierarchy -top npa_post_formal
cutpoint npa_post_tcg*/gained_o npa_post_tcg*/ungained_o npa_post_tcg*/sample_o npa_post_tcg*/key_o
prep -flatten -top npa_post_formal
memory_map
opt -full
setundef -anyseq -undriven

[files]
rtl rtl
formal/npa_post_stubs.sv
formal/npa_rec_check.sv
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
npa_post_formal.sv
