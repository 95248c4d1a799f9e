formal/npa_fifo_check.sv
formal/npa_axil_check.sv
formal/npa_axis_check.sv
formal/npa_shot_check.sv
formal/npa_bind.sv
