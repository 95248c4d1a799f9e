[tasks]
flop2: flop d2
flop3: flop d3
ram4: ram d4
ram5: ram d5

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
d2: read_slang -DFORMAL -I rtl --top npa_fifo_formal -GDEPTH=2 -GUSE_RAM=0 rtl/npa_pkg.sv rtl/lib/npa_ram_1r1w.sv rtl/lib/npa_fifo.sv formal/npa_fifo_check.sv formal/npa_fifo_formal.sv
d3: read_slang -DFORMAL -I rtl --top npa_fifo_formal -GDEPTH=3 -GUSE_RAM=0 rtl/npa_pkg.sv rtl/lib/npa_ram_1r1w.sv rtl/lib/npa_fifo.sv formal/npa_fifo_check.sv formal/npa_fifo_formal.sv
d4: read_slang -DFORMAL -I rtl --top npa_fifo_formal -GDEPTH=4 -GUSE_RAM=1 rtl/npa_pkg.sv rtl/lib/npa_ram_1r1w.sv rtl/lib/npa_fifo.sv formal/npa_fifo_check.sv formal/npa_fifo_formal.sv
d5: read_slang -DFORMAL -I rtl --top npa_fifo_formal -GDEPTH=5 -GUSE_RAM=1 rtl/npa_pkg.sv rtl/lib/npa_ram_1r1w.sv rtl/lib/npa_fifo.sv formal/npa_fifo_check.sv formal/npa_fifo_formal.sv
prep -top npa_fifo_formal
memory_map

[files]
rtl rtl
formal formal
