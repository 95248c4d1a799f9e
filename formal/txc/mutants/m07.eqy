[gold]
read_slang -DSYNTHESIS -I rtl --top npa_txc_seq -GNCH=16 -GNLAW=32 -GCLK_PER_SAMPLE=2 rtl/txc/npa_txc_pkg.sv rtl/lib/npa_sync.sv rtl/txc/npa_txc_seq.sv
prep -flatten -top npa_txc_seq

[gate]
read_slang -DSYNTHESIS -I rtl --top npa_txc_seq_m07 -GNCH=16 -GNLAW=32 -GCLK_PER_SAMPLE=2 rtl/txc/npa_txc_pkg.sv rtl/lib/npa_sync.sv mutant/npa_txc_seq_m07.sv
prep -flatten -top npa_txc_seq_m07
rename npa_txc_seq_m07 npa_txc_seq

[strategy sby]
use sby
depth 4
engine smtbmc yices
