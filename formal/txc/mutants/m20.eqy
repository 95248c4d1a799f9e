[gold]
read_slang -DFORMAL -I rtl --top npa_txc_chan -GDAC_W=8 -GWAVE_DEPTH=256 rtl/npa_interp_pkg.sv rtl/txc/npa_txc_pkg.sv macros/fakeram7_128x64.v macros/fakeram7_2048x39.v macros/fakeram7_256x256.v macros/fakeram7_256x32.v macros/fakeram7_256x34.v macros/fakeram7_64x21.v macros/fakeram7_64x25.v macros/fakeram7_64x256.v macros/fakeram7_64x28.v macros/fakeram_256x128.v macros/fakeram_256x64.v macros/fakeram_32x46.v macros/fakeram_512x8.v macros/fakeram_64x20.v macros/fakeram_64x22.v macros/fakeregfile_128x64.v macros/fakeregfile_32x46.v macros/fakeregfile_64x64.v rtl/lib/npa_ram_1rw.sv rtl/txc/npa_txc_interp.sv rtl/txc/npa_txc_chan.sv
prep -flatten -top npa_txc_chan

[gate]
read_slang -DFORMAL -I rtl --top npa_txc_chan_m20 -GDAC_W=8 -GWAVE_DEPTH=256 rtl/npa_interp_pkg.sv rtl/txc/npa_txc_pkg.sv macros/fakeram7_128x64.v macros/fakeram7_2048x39.v macros/fakeram7_256x256.v macros/fakeram7_256x32.v macros/fakeram7_256x34.v macros/fakeram7_64x21.v macros/fakeram7_64x25.v macros/fakeram7_64x256.v macros/fakeram7_64x28.v macros/fakeram_256x128.v macros/fakeram_256x64.v macros/fakeram_32x46.v macros/fakeram_512x8.v macros/fakeram_64x20.v macros/fakeram_64x22.v macros/fakeregfile_128x64.v macros/fakeregfile_32x46.v macros/fakeregfile_64x64.v rtl/lib/npa_ram_1rw.sv rtl/txc/npa_txc_interp.sv mutant/npa_txc_chan_m20.sv
prep -flatten -top npa_txc_chan_m20
rename npa_txc_chan_m20 npa_txc_chan

[strategy sby]
use sby
depth 4
engine smtbmc yices
