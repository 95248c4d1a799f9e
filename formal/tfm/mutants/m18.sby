[tasks]
model
trace

[options]
model: mode prep
trace: mode bmc
trace: depth 24

[engines]
trace: smtbmc yices

[script]
exec -- sed -e 's/OutFifoDepth = 512/OutFifoDepth = 4/' rtl/tfm/npa_tfm_pkg.sv > npa_tfm_pkg_small.sv
read_slang -DFORMAL -Wno-index-oob -I rtl -DNPA_OUT_MUTANT=npa_tfm_out_m18 --top npa_tfm_seq_out_miter npa_tfm_pkg_small.sv rtl/lib/npa_ram_1r1w.sv rtl/lib/npa_fifo.sv rtl/lib/npa_sync.sv rtl/npa_isqrt.sv rtl/tfm/npa_tfm_seq.sv rtl/tfm/npa_tfm_out.sv mutant/npa_tfm_out_m18.sv miter/npa_tfm_seq_out_miter.sv
prep -flatten -top npa_tfm_seq_out_miter
memory_map
setundef -zero -init
opt -full

[files]
rtl
mutant
miter
macros
design.f
