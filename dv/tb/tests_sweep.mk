# Sweep, swap, commit and error tests: name and fixed seed
TB_TESTS += t_throughput t_swap_stall t_swap_disarm t_swap_trigger t_commit_boundary t_sector \
            t_abort_setup t_strobe_stop t_split_bank t_skip_last t_gate_stall_end t_errors \
            t_reset_ports

TB_SEED_t_throughput      := 211
TB_SEED_t_swap_stall      := 223
TB_SEED_t_swap_disarm     := 227
TB_SEED_t_swap_trigger    := 229
TB_SEED_t_commit_boundary := 233
TB_SEED_t_sector          := 239
TB_SEED_t_abort_setup     := 241
TB_SEED_t_strobe_stop     := 251
TB_SEED_t_split_bank      := 257
TB_SEED_t_skip_last       := 263
TB_SEED_t_gate_stall_end  := 269
TB_SEED_t_errors          := 271
TB_SEED_t_reset_ports     := 277
