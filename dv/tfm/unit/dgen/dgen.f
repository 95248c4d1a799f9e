+incdir+rtl
rtl/tfm/npa_tfm_pkg.sv
rtl/tfm/npa_tfm_dgen_pkg.sv
rtl/npa_isqrt.sv
rtl/tfm/npa_tfm_dgen_mul.sv
rtl/tfm/npa_tfm_dgen_pipe.sv
rtl/tfm/npa_tfm_dgen.sv
dv/tfm/unit/dgen/tb_tfm_dgen.sv
