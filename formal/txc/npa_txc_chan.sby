[tasks]
dac8: files8 prove
dac8_reach: files8_reach reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 24
reach: expect fail
timeout 900

[engines]
prove: abc pdr
reach: abc bmc3

[script]
files8: read_slang -DFORMAL -DSYNTHESIS -I rtl --top npa_txc_chan_formal -GDAC_W=8 -GWAVE_DEPTH=256 -f chan_files.f
files8_reach: read_slang -DFORMAL -DSYNTHESIS -DNPA_FORMAL_REACH -I rtl --top npa_txc_chan_formal -GDAC_W=8 -GWAVE_DEPTH=256 -f chan_files.f
prep -flatten -top npa_txc_chan_formal
memory_map
opt -full
setundef -anyseq -undriven
techmap t:$shiftx
opt_clean
setundef -anyseq

[file chan_files.f]
rtl/npa_interp_pkg.sv
rtl/txc/npa_txc_pkg.sv
formal/txc/npa_txc_chan_stubs.sv
rtl/txc/npa_txc_interp.sv
rtl/txc/npa_txc_chan.sv
formal/txc/npa_txc_chan_check.sv
formal/txc/npa_txc_chan_formal.sv
formal/txc/npa_txc_chan_bind.sv

[files]
rtl rtl
formal formal
