// Binds the transmit proof checkers into the design so that the testbench runs them as assertions.
bind npa_txc_seq npa_txc_seq_check #(
    .NLAW(NLAW)
) u_seq_check (
    .*
);

bind npa_txc_chan npa_txc_chan_check #(
    .DAC_W(DAC_W)
) u_chan_check (
    .*
);
