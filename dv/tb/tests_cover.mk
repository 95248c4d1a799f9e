# Cover corner test: name and fixed seed
TB_TESTS += t_cover_corners

TB_SEED_t_cover_corners := 313
