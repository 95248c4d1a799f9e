// Binds the TFM proof checkers into the design so that the testbench runs them as assertions.
bind npa_tfm_top npa_axil_check u_axil_check (.*);

bind npa_axil_slave npa_tfm_regs_req_check u_req_check (.*);

bind npa_tfm_accum npa_tfm_accum_check #(
    .NPIX_MAX(NPIX_MAX)
) u_accum_check (
    .*
);

bind npa_tfm_out npa_tfm_img_check u_img_check (.*);
