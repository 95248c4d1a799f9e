// Binds the sequencer checker into the proof harness.
bind npa_txc_seq npa_txc_seq_check #(
    .NLAW(NLAW)
) u_seq_check (
    .*
);
