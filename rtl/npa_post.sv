// Echo processing of the beam stream into the record stream and the envelope items.
`include "npa_assert.svh"

module npa_post
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned CLK_PER_SAMPLE = 4
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  settings_t                                             settings_i,
    input  logic       [                  FirHalf-1:0][CoefW-1:0] fir_a_i,
    input  logic       [                  FirHalf-1:0][CoefW-1:0] fir_b_i,
    input  logic       [hil_coefs(CLK_PER_SAMPLE)-1:0][CoefW-1:0] hilbert_i,
    input  tcg_point_t [                TcgPoints-1:0]            tcg_i,
    input  logic                                                  desc_valid_i,
    input  rec_desc_t                                             desc_i,
    input  logic                                                  beam_valid_i,
    input  slot_tag_t                                             beam_tag_i,
    input  logic       [              BeamSampleW-1:0]            beam_i,
    input  logic       [                    WsumW-1:0]            beam_wsum_i,
    output logic                                                  env_valid_o,
    output slot_tag_t                                             env_tag_o,
    output logic       [                     EnvW-1:0]            env_gained_o,
    output logic       [                     EnvW-1:0]            env_ungained_o,
    output logic                                                  env_trunc_o,
    output logic       [                   AxisDw-1:0]            m_rec_tdata_o,
    output logic       [                   TuserW-1:0]            m_rec_tuser_o,
    output logic                                                  m_rec_tlast_o,
    output logic                                                  m_rec_tvalid_o,
    input  logic                                                  m_rec_tready_i,
    output logic                                                  idle_o,
    output logic                                                  ev_trunc_o,
    output logic                                                  ev_lost_o
);

  localparam int unsigned TagW = $bits(slot_tag_t);
  localparam int unsigned SquareW = 2 * EnvW;
  localparam int unsigned HalfW = EnvW / 2;
  localparam int unsigned InflightW = 8;

  // INPUT REGISTER
  logic                          in_valid_q;
  slot_tag_t                     in_tag_q;
  logic signed [BeamSampleW-1:0] in_sample_q;
  logic        [      WsumW-1:0] in_wsum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= beam_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beam_valid_i) begin
      in_tag_q    <= beam_tag_i;
      in_sample_q <= beam_i;
      in_wsum_q   <= beam_wsum_i;
    end
  end

  // APERTURE GAIN
  logic                          norm_valid;
  slot_tag_t                     norm_tag;
  logic signed [BeamSampleW-1:0] norm_sample;

  npa_post_norm u_norm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .norm_shift_i(settings_i.norm_shift),
      .in_valid_i  (in_valid_q),
      .in_tag_i    (in_tag_q),
      .in_sample_i (in_sample_q),
      .in_wsum_i   (in_wsum_q),
      .out_valid_o (norm_valid),
      .out_tag_o   (norm_tag),
      .out_sample_o(norm_sample)
  );

  // FIR
  logic                          fir_valid;
  logic signed [BeamSampleW-1:0] fir_sample;
  slot_tag_t                     fir_tag;

  npa_post_fir #(
      .NBEAM (NBEAM),
      .SIDE_W(TagW)
  ) u_fir (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .coef_a_i(fir_a_i),
      .coef_b_i(fir_b_i),
      .valid_i (norm_valid),
      .shift_i (norm_valid && norm_tag.kind == SlotData),
      .sample_i(norm_sample),
      .side_i  (norm_tag),
      .valid_o (fir_valid),
      .sample_o(fir_sample),
      .side_o  (fir_tag)
  );

  // HILBERT
  logic                          hil_valid;
  logic signed [BeamSampleW-1:0] hil_inphase;
  logic signed [BeamSampleW-1:0] hil_quadrature;
  slot_tag_t                     hil_tag;

  npa_post_hilbert #(
      .NBEAM         (NBEAM),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .SIDE_W        (TagW)
  ) u_hilbert (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .coef_i      (hilbert_i),
      .valid_i     (fir_valid),
      .shift_i     (fir_valid && fir_tag.kind == SlotData),
      .sample_i    (fir_sample),
      .side_i      (fir_tag),
      .valid_o     (hil_valid),
      .inphase_o   (hil_inphase),
      .quadrature_o(hil_quadrature),
      .side_o      (hil_tag)
  );

  // MAGNITUDE SQUARED
  // Each square is built from 11-bit halves: hi^2 and lo^2 do not overlap, so only the
  // cross term needs an adder.
  localparam int unsigned MagStages = 4;

  logic                          mag_valid_q  [MagStages];
  slot_tag_t                     mag_tag_q    [MagStages];
  logic signed [BeamSampleW-1:0] mag_inphase_q[MagStages];
  logic        [       EnvW-1:0] abs_i_q;
  logic        [       EnvW-1:0] abs_q_q;
  logic        [    2*HalfW-1:0] i_high_sq_q;
  logic        [    2*HalfW-1:0] i_cross_q;
  logic        [    2*HalfW-1:0] i_low_sq_q;
  logic        [    2*HalfW-1:0] q_high_sq_q;
  logic        [    2*HalfW-1:0] q_cross_q;
  logic        [    2*HalfW-1:0] q_low_sq_q;
  logic        [    SquareW-1:0] i_square_q;
  logic        [    SquareW-1:0] q_square_q;
  logic        [    SquareW-1:0] power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < MagStages; s++) begin
        mag_valid_q[s] <= 1'b0;
      end
    end else begin
      mag_valid_q[0] <= hil_valid;
      for (int s = 1; s < MagStages; s++) begin
        mag_valid_q[s] <= mag_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hil_valid) begin
      mag_tag_q[0] <= hil_tag;
      mag_inphase_q[0] <= hil_inphase;
      abs_i_q <= hil_inphase[BeamSampleW-1] ? EnvW'(-hil_inphase) : EnvW'(hil_inphase);
      abs_q_q <= hil_quadrature[BeamSampleW-1] ? EnvW'(-hil_quadrature) : EnvW'(hil_quadrature);
    end
    for (int s = 1; s < MagStages; s++) begin
      if (mag_valid_q[s-1]) begin
        mag_tag_q[s]     <= mag_tag_q[s-1];
        mag_inphase_q[s] <= mag_inphase_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q[0]) begin
      i_high_sq_q <= (2 * HalfW)'(abs_i_q[EnvW-1-:HalfW]) * (2 * HalfW)'(abs_i_q[EnvW-1-:HalfW]);
      i_cross_q   <= (2 * HalfW)'(abs_i_q[EnvW-1-:HalfW]) * (2 * HalfW)'(abs_i_q[HalfW-1:0]);
      i_low_sq_q  <= (2 * HalfW)'(abs_i_q[HalfW-1:0]) * (2 * HalfW)'(abs_i_q[HalfW-1:0]);
      q_high_sq_q <= (2 * HalfW)'(abs_q_q[EnvW-1-:HalfW]) * (2 * HalfW)'(abs_q_q[EnvW-1-:HalfW]);
      q_cross_q   <= (2 * HalfW)'(abs_q_q[EnvW-1-:HalfW]) * (2 * HalfW)'(abs_q_q[HalfW-1:0]);
      q_low_sq_q  <= (2 * HalfW)'(abs_q_q[HalfW-1:0]) * (2 * HalfW)'(abs_q_q[HalfW-1:0]);
    end
    if (mag_valid_q[1]) begin
      i_square_q <= {i_high_sq_q, i_low_sq_q} + (SquareW'(i_cross_q) << (HalfW + 1));
      q_square_q <= {q_high_sq_q, q_low_sq_q} + (SquareW'(q_cross_q) << (HalfW + 1));
    end
    if (mag_valid_q[2]) begin
      power_q <= i_square_q + q_square_q;
    end
  end

  // SQUARE ROOT
  logic                          root_valid;
  logic        [       EnvW-1:0] root;
  slot_tag_t                     root_tag;
  logic signed [BeamSampleW-1:0] root_inphase;

  npa_isqrt #(
      .IN_W  (SquareW),
      .SIDE_W(TagW + BeamSampleW)
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (mag_valid_q[MagStages-1]),
      .radicand_i(power_q),
      .side_i    ({mag_tag_q[MagStages-1], mag_inphase_q[MagStages-1]}),
      .valid_o   (root_valid),
      .root_o    (root),
      .side_o    ({root_tag, root_inphase})
  );

  // GAIN AND OUTPUT SAMPLE
  logic                      tcg_valid;
  slot_tag_t                 tcg_tag;
  logic signed [  NIdxW-1:0] tcg_index;
  logic                      tcg_item;
  logic                      tcg_final;
  logic        [   EnvW-1:0] tcg_gained;
  logic        [   EnvW-1:0] tcg_ungained;
  logic        [SampleW-1:0] tcg_sample;
  logic        [  SampleW:0] tcg_key;

  npa_post_tcg #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_tcg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tcg_i      (tcg_i),
      .rec_len_i  (settings_i.rec_len),
      .env_mode_i (settings_i.env_mode),
      .valid_i    (root_valid),
      .tag_i      (root_tag),
      .magnitude_i(root),
      .inphase_i  (root_inphase),
      .valid_o    (tcg_valid),
      .tag_o      (tcg_tag),
      .index_o    (tcg_index),
      .item_o     (tcg_item),
      .final_o    (tcg_final),
      .gained_o   (tcg_gained),
      .ungained_o (tcg_ungained),
      .sample_o   (tcg_sample),
      .key_o      (tcg_key)
  );

  // DECIMATION AND RECORD STREAM
  logic desc_held;
  logic retire;

  npa_post_out #(
      .NBEAM(NBEAM)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .decim_i       (settings_i.decim),
      .desc_valid_i  (desc_valid_i),
      .desc_i        (desc_i),
      .valid_i       (tcg_valid),
      .tag_i         (tcg_tag),
      .index_i       (tcg_index),
      .item_i        (tcg_item),
      .final_i       (tcg_final),
      .gained_i      (tcg_gained),
      .ungained_i    (tcg_ungained),
      .sample_i      (tcg_sample),
      .key_i         (tcg_key),
      .env_valid_o   (env_valid_o),
      .env_tag_o     (env_tag_o),
      .env_gained_o  (env_gained_o),
      .env_ungained_o(env_ungained_o),
      .env_trunc_o   (env_trunc_o),
      .m_rec_tdata_o (m_rec_tdata_o),
      .m_rec_tuser_o (m_rec_tuser_o),
      .m_rec_tlast_o (m_rec_tlast_o),
      .m_rec_tvalid_o(m_rec_tvalid_o),
      .m_rec_tready_i(m_rec_tready_i),
      .desc_held_o   (desc_held),
      .retire_o      (retire),
      .ev_trunc_o    (ev_trunc_o),
      .ev_lost_o     (ev_lost_o)
  );

  // IDLE
  // Closing beats that wait for the FIFO do not hold the unit busy, because no setting
  // changes them and a stalled stream must not block a commit.
  logic [InflightW-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (beam_valid_i != retire) begin
      inflight_q <= beam_valid_i ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  assign idle_o = inflight_q == '0 && !desc_held;

  logic unused_settings;
  assign unused_settings = ^{
    settings_i.start_delay,
    settings_i.dc_shift,
    settings_i.pulse_width,
    settings_i.fit_span_log2
  };

  // ASSERTIONS
  `NPA_ASSERT_INIT(post_nbeam_a, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT(post_inflight_bound_a, inflight_q < InflightW'(100))
  `NPA_ASSERT(post_retire_a, retire |-> inflight_q != '0 || beam_valid_i)
  `NPA_ASSERT_KNOWN(post_idle_known_a, idle_o)
  `NPA_ASSERT_KNOWN(post_tvalid_known_a, m_rec_tvalid_o)
  `NPA_ASSERT_KNOWN(post_env_valid_known_a, env_valid_o)
  `NPA_ASSERT_KNOWN(post_beam_valid_known_a, beam_valid_i)
  `NPA_ASSERT(post_marker_first_a,
              beam_valid_i && beam_tag_i.kind != SlotData |-> !beam_tag_i.first && !beam_tag_i.last)

endmodule
