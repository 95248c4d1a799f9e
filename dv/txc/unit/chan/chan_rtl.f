+incdir+rtl
rtl/npa_interp_pkg.sv
rtl/txc/npa_txc_pkg.sv
rtl/lib/npa_ram_1rw.sv
rtl/txc/npa_txc_interp.sv
rtl/txc/npa_txc_chan.sv
