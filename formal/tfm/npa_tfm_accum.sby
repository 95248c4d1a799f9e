[tasks]
pix16: files16 prove
pix32: files32 prove
pix16_reach: files16_reach reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 40
reach: expect fail
timeout 900

[engines]
prove: abc pdr
reach: abc bmc3

[script]
files16: read_slang -DFORMAL -I rtl --top npa_tfm_accum_formal -GNCH=16 -GNPIX_MAX=16 -f accum_files.f
files32: read_slang -DFORMAL -I rtl --top npa_tfm_accum_formal -GNCH=16 -GNPIX_MAX=32 -f accum_files.f
files16_reach: read_slang -DFORMAL -DNPA_FORMAL_REACH -I rtl --top npa_tfm_accum_formal -GNCH=16 -GNPIX_MAX=16 -f accum_files.f
prep -flatten -top npa_tfm_accum_formal
memory_map
opt -full
setundef -anyseq -undriven

[file accum_files.f]
rtl/tfm/npa_tfm_pkg.sv
rtl/lib/npa_ram_1rw.sv
rtl/tfm/npa_tfm_accum.sv
formal/tfm/npa_tfm_accum_check.sv
formal/tfm/npa_tfm_accum_formal.sv

[files]
rtl rtl
formal formal
