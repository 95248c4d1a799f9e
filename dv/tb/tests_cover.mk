# Cover corner tests: names and fixed seeds
TB_TESTS += t_cover_corners t_cover_swap_read

TB_SEED_t_cover_corners   := 313
TB_SEED_t_cover_swap_read := 317
