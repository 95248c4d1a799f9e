+incdir+rtl
rtl/npa_interp_pkg.sv
rtl/txc/npa_txc_pkg.sv
rtl/lib/npa_ram_1r1w.sv
rtl/lib/npa_ram_1rw.sv
rtl/lib/npa_sync.sv
rtl/lib/npa_reset_sync.sv
rtl/lib/npa_axil_slave.sv
rtl/txc/npa_txc_regs_events.sv
rtl/txc/npa_txc_regs_mem.sv
rtl/txc/npa_txc_regs.sv
rtl/txc/npa_txc_seq.sv
rtl/txc/npa_txc_lawmem.sv
rtl/txc/npa_txc_fetch.sv
rtl/txc/npa_txc_interp.sv
rtl/txc/npa_txc_chan.sv
rtl/txc/npa_txc_top.sv
