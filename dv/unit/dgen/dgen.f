+incdir+rtl
rtl/npa_pkg.sv
rtl/npa_interp_pkg.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_ram_1rw.sv
rtl/lib/npa_fifo.sv
rtl/lib/npa_sync.sv
rtl/lib/npa_reset_sync.sv
rtl/npa_dgen_lane.sv
rtl/npa_dgen.sv
rtl/npa_sum_lane.sv
rtl/npa_adder_tree.sv
rtl/npa_sum.sv
dv/unit/dgen/tb_dgen.sv
