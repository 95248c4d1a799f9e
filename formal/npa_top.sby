[tasks]
axil: axil_harness drop_stream
stream: axil_harness drop_axil
stream_reach: axil_reach drop_axil reach
shot: shot_harness
shot_reach: shot_reach reach

[options]
mode bmc
axil_harness: depth 40
axil_reach: depth 40
shot_harness: depth 128
shot_reach: depth 128
reach: expect fail
timeout 900

[engines]
abc bmc3

[script]
axil_harness: read_slang -DFORMAL --best-effort-hierarchy --top npa_top_formal -f rtl/npa.f syn/macros/*.v formal/npa_axil_check.sv formal/npa_axis_check.sv formal/npa_top_formal.sv
axil_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH --best-effort-hierarchy --top npa_top_formal -f rtl/npa.f syn/macros/*.v formal/npa_axil_check.sv formal/npa_axis_check.sv formal/npa_top_formal.sv
shot_harness: read_slang -DFORMAL --best-effort-hierarchy --top npa_top_shot_formal -f rtl/npa.f syn/macros/*.v formal/npa_shot_check.sv formal/npa_top_shot_formal.sv
shot_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH --best-effort-hierarchy --top npa_top_shot_formal -f rtl/npa.f syn/macros/*.v formal/npa_shot_check.sv formal/npa_top_shot_formal.sv
hierarchy
cutpoint fake* npa_chan_lane* npa_dgen_lane* npa_tx* npa_sum_lane* npa_adder_tree* npa_post_norm* npa_post_fir* npa_post_hilbert* npa_post_tcg* npa_isqrt* npa_gate_unit* npa_gate_div*
drop_stream: chformal -remove npa_axis_check*
drop_axil: chformal -remove npa_axil_check*
hierarchy
prep -flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq -undriven
setundef -anyseq

[files]
rtl rtl
syn syn
formal formal
