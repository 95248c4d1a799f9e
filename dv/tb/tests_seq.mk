# Sequencer corner tests: name and fixed seed
TB_TESTS    += t_swap_empty t_abort_tail
TB_INCLUDES += dv/tb/npa_tb_tests_seq.svh

TB_SEED_t_swap_empty := 457
TB_SEED_t_abort_tail := 461
