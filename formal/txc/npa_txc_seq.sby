[tasks]
nch8: files8 prove
nch8_reach: files8_reach reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 30
reach: expect fail
timeout 900

[engines]
prove: abc pdr
reach: abc bmc3

[script]
files8: read_slang -DFORMAL -DSYNTHESIS -I rtl --top npa_txc_seq_formal -GNCH=8 -GNLAW=4 -f seq_files.f
files8_reach: read_slang -DFORMAL -DSYNTHESIS -DNPA_FORMAL_REACH -I rtl --top npa_txc_seq_formal -GNCH=8 -GNLAW=4 -f seq_files.f
prep -flatten -top npa_txc_seq_formal
memory_map
opt -full
setundef -anyseq -undriven

[file seq_files.f]
rtl/txc/npa_txc_pkg.sv
rtl/lib/npa_sync.sv
rtl/txc/npa_txc_seq.sv
formal/txc/npa_txc_seq_check.sv
formal/txc/npa_txc_seq_formal.sv
formal/txc/npa_txc_seq_bind.sv

[files]
rtl rtl
formal formal
