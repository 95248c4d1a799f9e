# Aperture gain, growth start and fit span tests: name and fixed seed
TB_TESTS += t_aperture_gain t_growth_start t_fit_span

TB_SEED_t_aperture_gain := 281
TB_SEED_t_growth_start  := 283
TB_SEED_t_fit_span      := 293
