+incdir+rtl
rtl/npa_pkg.sv
rtl/npa_interp_pkg.sv
rtl/npa_hilbert_pkg.sv
rtl/npa_recip_pkg.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_ram_1rw.sv
rtl/lib/npa_fifo.sv
rtl/lib/npa_sync.sv
rtl/lib/npa_reset_sync.sv
rtl/npa_regs_pkg.sv
rtl/npa_regs_axi.sv
rtl/npa_lawmem.sv
rtl/npa_regs_shadow.sv
rtl/npa_regs_events.sv
rtl/npa_regs.sv
rtl/npa_seq_trig.sv
rtl/npa_seq_fetch.sv
rtl/npa_seq_slot.sv
rtl/npa_seq.sv
rtl/npa_tx.sv
rtl/npa_chan_trim.sv
rtl/npa_chan_lane.sv
rtl/npa_chan.sv
rtl/npa_dgen_lane.sv
rtl/npa_dgen.sv
rtl/npa_sum_lane.sv
rtl/npa_adder_tree.sv
rtl/npa_sum.sv
rtl/npa_post_fir.sv
rtl/npa_post_hilbert.sv
rtl/npa_isqrt.sv
rtl/npa_post_tcg.sv
rtl/npa_post_out.sv
rtl/npa_post_norm.sv
rtl/npa_post.sv
rtl/npa_gate_pkg.sv
rtl/npa_gate_div.sv
rtl/npa_gate_unit.sv
rtl/npa_gate_format.sv
rtl/npa_gate.sv
rtl/npa_top.sv
