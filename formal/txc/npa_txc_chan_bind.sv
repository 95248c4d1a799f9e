// Binds the element checker into the proof harness.
bind npa_txc_chan npa_txc_chan_check #(
    .DAC_W(DAC_W)
) u_chan_check (
    .*
);
