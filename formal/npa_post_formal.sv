// Formal harness of the echo processing unit with a free but legal slot and descriptor source.
module npa_post_formal
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM          = 1,
    parameter int unsigned CLK_PER_SAMPLE = 2,
    parameter int unsigned MAX_LEN        = 6,   // longest record in the proof, samples
    parameter int unsigned PROGRESS_LAT   = 24,
    parameter int unsigned ENV_LAT        = 20,
    parameter bit          COMMIT         = 1'b0  // settings commits on an idle unit
) (
    input logic clk_i,
    input logic rst_ni,

    // SOURCE CHOICES
    input logic                          push_i,
    input rec_desc_t                     desc_i,
    input logic                          issue_i,
    input logic                          abort_i,
    input logic                          sweep_end_i,
    input logic signed [      NIdxW-1:0] next_n_i,
    input logic                          ovr_i,
    input logic                          clamp_i,
    input logic                          norm_i,
    input slot_tag_t                     marker_tag_i,
    input logic        [BeamSampleW-1:0] beam_i,
    input logic        [      WsumW-1:0] beam_wsum_i,
    input logic                          commit_i,

    // SETTINGS AND COEFFICIENTS
    input settings_t                                             settings_i,
    input logic       [                  FirHalf-1:0][CoefW-1:0] fir_a_i,
    input logic       [                  FirHalf-1:0][CoefW-1:0] fir_b_i,
    input logic       [hil_coefs(CLK_PER_SAMPLE)-1:0][CoefW-1:0] hilbert_i,
    input tcg_point_t [                TcgPoints-1:0]            tcg_i,

    // STREAM AND MARK
    input logic             m_rec_tready_i,
    input logic             mark_i,
    input logic [BeamW-1:0] mark_beam_i
);

  localparam int unsigned Roll = roll(CLK_PER_SAMPLE);
  localparam logic signed [NIdxW-1:0] FirstN = -NIdxW'(Roll);
  localparam logic signed [NIdxW-1:0] LeadN = NIdxW'(Roll - 1);  // slot whose output is record sample 0
  localparam int unsigned GapW = 4;

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // SETTINGS AND DESCRIPTORS
  // Settings change only by a commit on an idle pipeline. Without COMMIT they are held for
  // the whole run, and with it a commit may come in any cycle in which the unit is idle and
  // the new settings apply from the next cycle. Descriptor fields are passed on bit by bit,
  // so one free bit of LAW and ENTRY is enough to tell the marked descriptor from the others.
  settings_t settings_q;
  logic      commit;
  logic      commit_q;

  assign commit = COMMIT && commit_i;

  always_ff @(posedge clk_i) begin
    settings_q <= settings_i;
    commit_q   <= commit;
  end

  always_comb begin
    assume (settings_i.rec_len >= 15'd1 && settings_i.rec_len <= 15'(MAX_LEN));
    assume (settings_i.decim >= 5'd1 && settings_i.decim <= 5'd16);
    assume (int'(mark_beam_i) < NBEAM);
    for (int b = 0; b < MaxNbeam; b++) assume (desc_i.law[b][LawW-1:1] == '0);
    assume (desc_i.entry[15:1] == '0);
    if (!first_q && !commit_q) assume (settings_i == settings_q);
  end

  // UNIT OUTPUTS
  logic                     env_valid;
  slot_tag_t                env_tag;
  logic        [  EnvW-1:0] env_gained;
  logic        [  EnvW-1:0] env_ungained;
  logic                     env_trunc;
  logic        [AxisDw-1:0] rec_tdata;
  logic        [TuserW-1:0] rec_tuser;
  logic                     rec_tlast;
  logic                     rec_tvalid;
  logic                     idle;
  logic                     ev_trunc;
  logic                     ev_lost;

  // SLOT SOURCE
  // Shots issue in the order of their descriptors. A group is one slot of every beam in
  // consecutive cycles, and groups start at least CLK_PER_SAMPLE cycles apart. A descriptor
  // is pushed only while the unit holds fewer than two, counted out at its gate-side items. Ahead of the
  // slot whose output is record sample 0 the source may skip slots, which covers the leading
  // roll of every length at little depth.
  logic        [       1:0] held_q;
  logic                     active_q;
  logic        [ BeamW-1:0] beam_q;
  logic signed [ NIdxW-1:0] n_q;
  logic        [  GapW-1:0] gap_q;
  logic signed [ NIdxW-1:0] last_n;
  logic                     in_group;
  logic                     boundary;
  logic                     group_start;
  logic                     marker;
  logic signed [ NIdxW-1:0] group_n;
  logic                     slot_valid;
  slot_tag_t                slot_tag;
  logic                     pop;
  logic                     push;
  logic        [       1:0] queued_q;
  logic                     queue_pop;

  assign last_n = NIdxW'(settings_i.rec_len) + NIdxW'(Roll) - 1'b1;
  assign in_group = beam_q != '0;
  assign boundary = !in_group;
  assign group_start = rst_ni && boundary && issue_i && held_q != '0 && gap_q >= GapW'(CLK_PER_SAMPLE);
  assign marker = rst_ni && boundary && !group_start && (abort_i || sweep_end_i);

  always_comb begin
    if (!active_q) begin
      group_n = FirstN;
    end else if (n_q < LeadN) begin
      group_n = next_n_i;
    end else begin
      group_n = n_q + 1'b1;
    end
  end

  always_comb begin
    if (active_q && n_q < LeadN && boundary && issue_i) begin
      assume (next_n_i > n_q && next_n_i <= LeadN);
    end
    if (abort_i) assume (held_q != '0 && !sweep_end_i);
    if (sweep_end_i) assume (!active_q);
  end

  always_comb begin
    slot_valid = 1'b0;
    slot_tag   = marker_tag_i;
    if (rst_ni && in_group) begin
      slot_valid     = 1'b1;
      slot_tag       = '0;
      slot_tag.kind  = SlotData;
      slot_tag.beam  = beam_q;
      slot_tag.n     = n_q;
      slot_tag.first = n_q == FirstN;
      slot_tag.last  = n_q == last_n;
      slot_tag.ovr   = slot_tag.last && ovr_i;
      slot_tag.clamp = slot_tag.last && clamp_i;
      slot_tag.norm  = norm_i;
    end else if (group_start) begin
      slot_valid     = 1'b1;
      slot_tag       = '0;
      slot_tag.kind  = SlotData;
      slot_tag.beam  = '0;
      slot_tag.n     = group_n;
      slot_tag.first = group_n == FirstN;
      slot_tag.last  = group_n == last_n;
      slot_tag.ovr   = slot_tag.last && ovr_i;
      slot_tag.clamp = slot_tag.last && clamp_i;
      slot_tag.norm  = norm_i;
    end else if (marker) begin
      slot_valid     = 1'b1;
      slot_tag.kind  = abort_i ? SlotAbort : SlotSweepEnd;
      slot_tag.first = 1'b0;
      slot_tag.last  = 1'b0;
    end
  end

  assign pop  = slot_valid && (slot_tag.kind == SlotAbort ||
                (slot_tag.kind == SlotData && slot_tag.last && slot_tag.beam == BeamW'(NBEAM - 1)));
  assign queue_pop = env_valid && (env_tag.kind == SlotAbort ||
                     (env_tag.kind == SlotData && env_tag.last && !env_tag.first &&
                      env_tag.beam == BeamW'(NBEAM - 1)));
  assign push = rst_ni && push_i && queued_q != 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      queued_q <= '0;
      active_q <= 1'b0;
      beam_q   <= '0;
      n_q      <= '0;
      gap_q    <= '1;
    end else begin
      held_q   <= held_q + 2'(push) - 2'(pop);
      queued_q <= queued_q + 2'(push) - 2'(queue_pop);
      if (group_start) begin
        n_q      <= group_n;
        active_q <= 1'b1;
        gap_q    <= GapW'(1);
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
      if (group_start || in_group) begin
        beam_q <= (int'(slot_tag.beam) == NBEAM - 1) ? '0 : slot_tag.beam + 1'b1;
      end
      if (pop) begin
        active_q <= 1'b0;
      end
    end
  end

  // ONE MARKED DESCRIPTOR
  logic marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
    end else if (push && mark_i) begin
      marked_q <= 1'b1;
    end
  end

  always_comb begin
    if (marked_q) assume (!mark_i);
  end

  // UNIT
  npa_post #(
      .NBEAM         (NBEAM),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .settings_i    (settings_i),
      .fir_a_i       (fir_a_i),
      .fir_b_i       (fir_b_i),
      .hilbert_i     (hilbert_i),
      .tcg_i         (tcg_i),
      .desc_valid_i  (push),
      .desc_i        (desc_i),
      .beam_valid_i  (slot_valid),
      .beam_tag_i    (slot_tag),
      .beam_i        (beam_i),
      .beam_wsum_i   (beam_wsum_i),
      .env_valid_o   (env_valid),
      .env_tag_o     (env_tag),
      .env_gained_o  (env_gained),
      .env_ungained_o(env_ungained),
      .env_trunc_o   (env_trunc),
      .m_rec_tdata_o (rec_tdata),
      .m_rec_tuser_o (rec_tuser),
      .m_rec_tlast_o (rec_tlast),
      .m_rec_tvalid_o(rec_tvalid),
      .m_rec_tready_i(m_rec_tready_i),
      .idle_o        (idle),
      .ev_trunc_o    (ev_trunc),
      .ev_lost_o     (ev_lost)
  );

  // CHECKERS
  // Without COMMIT the harness checks the record framing at the ports. With it, it checks
  // that after a reset or a commit the next data slot at the TCG stage opens a record. The
  // register file applies a commit only while npa_post and npa_gate are both idle, and only
  // the first of these is required here.
  if (COMMIT) begin : g_tcg_check
    always_comb begin
      if (commit_i) assume (rst_ni && idle);
    end

    npa_tcg_frame_check u_check (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .commit_i(commit),
        .valid_i (u_dut.u_tcg.valid_i),
        .tag_i   (u_dut.u_tcg.tag_i)
    );
  end else begin : g_rec_check
    npa_rec_check #(
        .NBEAM       (NBEAM),
        .PROGRESS_LAT(PROGRESS_LAT),
        .ENV_LAT     (ENV_LAT)
    ) u_check (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .settings_i    (settings_i),
        .desc_valid_i  (push),
        .desc_i        (desc_i),
        .beam_valid_i  (slot_valid),
        .beam_tag_i    (slot_tag),
        .env_valid_o   (env_valid),
        .env_tag_o     (env_tag),
        .m_rec_tdata_o (rec_tdata),
        .m_rec_tuser_o (rec_tuser),
        .m_rec_tlast_o (rec_tlast),
        .m_rec_tvalid_o(rec_tvalid),
        .m_rec_tready_i(m_rec_tready_i),
        .ev_trunc_o    (ev_trunc),
        .ev_lost_o     (ev_lost),
        .mark_i        (mark_i),
        .mark_beam_i   (mark_beam_i)
    );
  end

  logic unused_outputs;
  assign unused_outputs = ^{env_gained, env_ungained, env_trunc, idle};

endmodule
