+incdir+rtl
rtl/txc/npa_txc_pkg.sv
rtl/lib/npa_ram_1rw.sv
rtl/txc/npa_txc_lawmem.sv
rtl/txc/npa_txc_fetch.sv
dv/txc/unit/fetch/tb_txc_fetch.sv
