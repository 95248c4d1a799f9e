[tasks]
beam1: files_b1 prove
beam2: files_b2 prove
beam1_reach: files_b1_reach reach
beam2_reach: files_b2_reach reach
beam1_abort: files_b1_abort reach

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
exec -- sed -e 's/GateFifoDepth = 256/GateFifoDepth = 16/' rtl/npa_pkg.sv > npa_pkg_small.sv
files_b1: read_slang -DFORMAL -I rtl --top npa_gate_formal -GNBEAM=1 -f gate_files.f
files_b2: read_slang -DFORMAL -I rtl --top npa_gate_formal -GNBEAM=2 -f gate_files.f
files_b1_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH -I rtl --top npa_gate_formal -GNBEAM=1 -f gate_files.f
files_b2_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH -I rtl --top npa_gate_formal -GNBEAM=2 -f gate_files.f
files_b1_abort: read_slang -DFORMAL -DNPA_FORMAL_REACH_ABORT -I rtl --top npa_gate_formal -GNBEAM=1 -f gate_files.f
prep -flatten -top npa_gate_formal
memory_map
opt -full
setundef -anyseq -undriven

[files]
rtl rtl
formal/npa_gate_queue_check.sv
formal/npa_gate_formal.sv

[file gate_files.f]
npa_pkg_small.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_fifo.sv
rtl/npa_gate_pkg.sv
rtl/npa_gate_div.sv
rtl/npa_gate_unit.sv
rtl/npa_gate_format.sv
rtl/npa_gate.sv
npa_gate_queue_check.sv
npa_gate_formal.sv
