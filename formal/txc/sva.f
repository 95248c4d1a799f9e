formal/txc/npa_txc_seq_check.sv
formal/txc/npa_txc_chan_check.sv
formal/txc/npa_txc_bind.sv
