# Echo processing and gate tests: name and fixed seed
TB_TESTS += t_gates_edges t_decim_len t_fir_bandpass t_fir_chirp t_tcg_steep t_weak_echo \
            t_hilbert t_gate_latency

TB_SEED_t_gates_edges  := 103
TB_SEED_t_decim_len    := 107
TB_SEED_t_fir_bandpass := 109
TB_SEED_t_fir_chirp    := 113
TB_SEED_t_tcg_steep    := 127
TB_SEED_t_weak_echo    := 131
TB_SEED_t_hilbert      := 137
TB_SEED_t_gate_latency := 139
