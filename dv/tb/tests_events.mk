# Status event timing test: name and fixed seed
TB_TESTS += t_event_timing

TB_SEED_t_event_timing := 337
