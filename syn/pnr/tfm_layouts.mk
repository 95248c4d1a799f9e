# The TFM engine is laid out whole at a reduced size. The delay generator, the
# pixel sum, a capture lane, the image memory and the output, whose longest
# paths grow with NCH or NPIX_MAX, are also laid out alone at the default sizes.
PNR_LAYOUTS ?= top dgen sum capture_lane accum out

PNR_TOP_top             := npa_tfm_top
PNR_PARAMS_top          := NCH=16 CLK_PER_SAMPLE=2 ADC_W=14 ASCAN_DEPTH=512 NPIX_MAX=4096
PNR_TOP_dgen            := npa_tfm_dgen
PNR_PARAMS_dgen         := NCH=64 ASCAN_DEPTH=2048
PNR_TOP_sum             := npa_tfm_sum
PNR_PARAMS_sum          := NCH=64
PNR_TOP_capture_lane    := npa_tfm_capture_lane
PNR_PARAMS_capture_lane := CLK_PER_SAMPLE=4 ADC_W=12 ASCAN_DEPTH=2048
PNR_TOP_accum           := npa_tfm_accum
PNR_PARAMS_accum        := NCH=64 NPIX_MAX=65536
PNR_TOP_out             := npa_tfm_out
PNR_PARAMS_out          := NCH=64

# The reset synchronizer drives the clears, so the reduced engine is proved
# through a copy whose synchronizer flip-flops store their true value.
PNR_SYNC_top := u_reset_sync.meta_q u_reset_sync.sync_q

# Every x of the RTL must agree in each of these proofs.
PNR_X_OPEN ?=
