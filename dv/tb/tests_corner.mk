# Corner tests: name and fixed seed
TB_TESTS += t_abort_idle t_knots t_taper t_tcg_saturate t_axi_corners t_strobe_early

TB_SEED_t_abort_idle   := 401
TB_SEED_t_knots        := 409
TB_SEED_t_taper        := 419
TB_SEED_t_tcg_saturate := 421
TB_SEED_t_axi_corners  := 431
TB_SEED_t_strobe_early := 433
