formal/npa_fifo_check.sv
formal/npa_axil_check.sv
formal/npa_axis_check.sv
formal/npa_shot_check.sv
formal/npa_rec_check.sv
formal/npa_gate_queue_check.sv
formal/npa_tcg_frame_check.sv
formal/npa_bind.sv
