[gold]
read_slang -DSYNTHESIS -Wno-index-oob -I rtl --top npa_txc_regs_mem -GNCH=16 -GNLAW=4 -GWAVE_DEPTH=256 rtl/txc/npa_txc_pkg.sv rtl/lib/npa_ram_1r1w.sv rtl/txc/npa_txc_regs_mem.sv
prep -flatten -top npa_txc_regs_mem
memory_map

[gate]
read_slang -DSYNTHESIS -Wno-index-oob -I rtl --top npa_txc_regs_mem_m03 -GNCH=16 -GNLAW=4 -GWAVE_DEPTH=256 rtl/txc/npa_txc_pkg.sv rtl/lib/npa_ram_1r1w.sv mutant/npa_txc_regs_mem_m03.sv
prep -flatten -top npa_txc_regs_mem_m03
memory_map
rename npa_txc_regs_mem_m03 npa_txc_regs_mem

[strategy sby]
use sby
depth 4
engine smtbmc yices
