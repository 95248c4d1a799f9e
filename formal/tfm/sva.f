rtl/npa_pkg.sv
formal/npa_axil_check.sv
formal/tfm/npa_tfm_regs_req_check.sv
formal/tfm/npa_tfm_accum_check.sv
formal/tfm/npa_tfm_img_check.sv
formal/tfm/npa_tfm_bind.sv
