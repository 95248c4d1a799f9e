+incdir+rtl
rtl/npa_pkg.sv
rtl/npa_recip_pkg.sv
rtl/npa_post_norm.sv
dv/tb/npa_post_norm_check.sv
dv/tb/npa_model_dpi_pkg.sv
dv/unit/norm/tb_norm.sv
