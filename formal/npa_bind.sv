// Binds the proof checkers into the design so that the testbench runs them as assertions.
bind npa_fifo npa_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .*,
    .mark_i(1'b1)
);

bind npa_top npa_axil_check u_axil_check (.*);

bind npa_top npa_axis_check u_rec_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tdata_i (m_rec_tdata_o),
    .tuser_i (m_rec_tuser_o),
    .tlast_i (m_rec_tlast_o),
    .tvalid_i(m_rec_tvalid_o),
    .tready_i(m_rec_tready_i)
);

bind npa_top npa_axis_check u_gate_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tdata_i (m_gate_tdata_o),
    .tuser_i (m_gate_tuser_o),
    .tlast_i (m_gate_tlast_o),
    .tvalid_i(m_gate_tvalid_o),
    .tready_i(m_gate_tready_i)
);

bind npa_top npa_shot_check #(.CLK_PER_SAMPLE(CLK_PER_SAMPLE)) u_shot_check (.*);

// The next descriptor is marked once the last marked record is accounted, and the beam
// followed turns with the sweep position.
bind npa_post npa_rec_check #(
    .NBEAM(NBEAM)
) u_rec_check (
    .*,
    .mark_i     (1'b1),
    .mark_beam_i(desc_i.entry[2:0])
);

// The queue checker also reads the queue's own handshake and the result buffers, where a
// record's result takes the descriptor at the head of the queue.
bind npa_gate npa_gate_queue_check #(
    .NBEAM(NBEAM)
) u_queue_check (
    .*,
    .queue_ready_i(desc_ready),
    .queue_pop_i  (desc_pop),
    .res_i        (res),
    .mark_i       (1'b1)
);

// The TCG stage reads the active table that the register file's commit replaces, so the
// checker takes the commit strobe and the stage input from inside the top.
bind npa_top npa_tcg_frame_check u_tcg_frame_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_n),
    .commit_i(u_regs.commit_apply),
    .valid_i (u_post.u_tcg.valid_i),
    .tag_i   (u_post.u_tcg.tag_i)
);
