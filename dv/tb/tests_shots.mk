# Overlapping shot tests: name and fixed seed
TB_TESTS    += t_tx_overlap t_abort_trunc_gate t_tx_abort_overlap t_tx_arm_wait
TB_INCLUDES += dv/tb/npa_tb_tests_shots.svh

TB_SEED_t_tx_overlap       := 463
TB_SEED_t_abort_trunc_gate := 467
TB_SEED_t_tx_abort_overlap := 469
TB_SEED_t_tx_arm_wait      := 479
