# Register timing tests: name and fixed seed
TB_TESTS += t_reg_timing t_reg_races

TB_SEED_t_reg_timing   := 307
TB_SEED_t_reg_races    := 311
