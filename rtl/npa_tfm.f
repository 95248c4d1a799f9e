+incdir+rtl
rtl/tfm/npa_tfm_pkg.sv
rtl/tfm/npa_tfm_dgen_pkg.sv
rtl/npa_hilbert_pkg.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_ram_1rw.sv
rtl/lib/npa_fifo.sv
rtl/lib/npa_sync.sv
rtl/lib/npa_reset_sync.sv
rtl/npa_chan_trim.sv
rtl/npa_isqrt.sv
rtl/npa_adder_tree.sv
rtl/lib/npa_axil_slave.sv
rtl/tfm/npa_tfm_regs_table.sv
rtl/tfm/npa_tfm_regs_events.sv
rtl/tfm/npa_tfm_regs.sv
rtl/tfm/npa_tfm_seq.sv
rtl/tfm/npa_tfm_capture_lane.sv
rtl/tfm/npa_tfm_capture.sv
rtl/tfm/npa_tfm_dgen_mul.sv
rtl/tfm/npa_tfm_dgen_pipe.sv
rtl/tfm/npa_tfm_dgen.sv
rtl/tfm/npa_tfm_sum_lane.sv
rtl/tfm/npa_tfm_sum.sv
rtl/tfm/npa_tfm_accum.sv
rtl/tfm/npa_tfm_out.sv
rtl/tfm/npa_tfm_top.sv
