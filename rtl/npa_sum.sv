// Fractional-delay interpolation, apodized channel sum, weight sum and beam normalize.
`include "npa_assert.svh"

module npa_sum
  import npa_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [2:0] norm_shift_i,

    // DELAY GENERATOR
    input logic                             dg_valid_i,
    input slot_tag_t                        dg_tag_i,
    input logic      [NCH-1:0][ PhaseW-1:0] dg_phase_i,
    input logic      [NCH-1:0][WeightW-1:0] dg_weight_i,

    // CHANNEL WINDOWS
    input logic                             win_valid_i,
    input logic [NCH-1:0][3:0][SampleW-1:0] win_i,

    // BEAM SAMPLES
    output logic                        beam_valid_o,
    output slot_tag_t                   beam_tag_o,
    output logic      [BeamSampleW-1:0] beam_o,
    output logic      [      WsumW-1:0] beam_wsum_o
);

  localparam int unsigned LaneLat = 4;
  localparam int unsigned TreeLat = (NCH > 1) ? $clog2(NCH) : 0;
  localparam int unsigned NormLat = 2;
  localparam int unsigned SumLat = ChanRdLat + LaneLat + TreeLat + NormLat;
  localparam int unsigned WindowStage = ChanRdLat - 1;
  localparam int unsigned RoundW = TreeW + 1;
  localparam int unsigned NormShiftW = 3;
  localparam int unsigned ShiftW = $clog2(BeamFracW + 2 ** NormShiftW);
  localparam int unsigned WeightTreeW = WeightW + 1 + TreeLat;  // signed tree of unsigned weights
  localparam int unsigned WsumDelay = SumLat - TreeLat - 1;

  localparam logic signed [RoundW-1:0] BeamMax = RoundW'(2 ** (BeamSampleW - 1) - 1);
  localparam logic signed [RoundW-1:0] BeamMin = -RoundW'(2 ** (BeamSampleW - 1));

  // TAG PIPELINE
  logic      [SumLat-1:0] valid_q;
  slot_tag_t              tag_q   [SumLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = 0; stage < SumLat; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      valid_q  <= {valid_q[SumLat-2:0], dg_valid_i};
      tag_q[0] <= dg_tag_i;
      for (int stage = 1; stage < SumLat; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // PHASE AND WEIGHT ALIGNMENT
  // Phases arrive one cycle before the window because each lane registers its coefficients.
  logic [WindowStage-1:0][NCH-1:0][ PhaseW-1:0] phase_q;
  logic [  ChanRdLat-1:0][NCH-1:0][WeightW-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    phase_q[0]  <= dg_phase_i;
    weight_q[0] <= dg_weight_i;
    for (int stage = 1; stage < WindowStage; stage++) begin
      phase_q[stage] <= phase_q[stage-1];
    end
    for (int stage = 1; stage < ChanRdLat; stage++) begin
      weight_q[stage] <= weight_q[stage-1];
    end
  end

  // LANES
  logic [NCH-1:0][ProdW-1:0] product;

  for (genvar lane = 0; lane < NCH; lane++) begin : g_lane
    npa_sum_lane u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .phase_i  (phase_q[WindowStage-1][lane]),
        .window_i (win_i[lane]),
        .weight_i (weight_q[ChanRdLat-1][lane]),
        .product_o(product[lane])
    );
  end

  // ADDER TREE
  logic signed [TreeW-1:0] beam_sum;

  npa_adder_tree #(
      .N    (NCH),
      .W_IN (ProdW),
      .W_OUT(TreeW)
  ) u_tree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (product),
      .sum_o (beam_sum)
  );

  // WEIGHT SUM
  // The weight tree starts on the cycle the weights arrive and its result waits for the beam
  // sample in a narrow delay line, which is cheaper than delaying NCH weights.
  logic [NCH-1:0][WeightW:0] weight_term;
  logic signed [WeightTreeW-1:0] weight_total;
  logic [WsumDelay-1:0][WsumW-1:0] wsum_q;

  for (genvar lane = 0; lane < NCH; lane++) begin : g_weight
    assign weight_term[lane] = {1'b0, dg_weight_i[lane]};
  end

  npa_adder_tree #(
      .N    (NCH),
      .W_IN (WeightW + 1),
      .W_OUT(WeightTreeW)
  ) u_weight_tree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (weight_term),
      .sum_o (weight_total)
  );

  // The tree's sign bit is always clear, and at NCH = 128 it lies above W.
  logic unused_weight_sign;
  assign unused_weight_sign = weight_total[WeightTreeW-1];

  always_ff @(posedge clk_i) begin
    wsum_q[0] <= WsumW'(unsigned'(weight_total));
    for (int stage = 1; stage < WsumDelay; stage++) begin
      wsum_q[stage] <= wsum_q[stage-1];
    end
  end

  // NORMALIZE ROUNDING
  logic signed [    RoundW-1:0] rounded_q;
  logic        [NormShiftW-1:0] norm_shift_q;

  always_ff @(posedge clk_i) begin
    rounded_q    <= RoundW'(beam_sum) + (RoundW'(1) <<< (BeamFracW - 1 + 32'(norm_shift_i)));
    norm_shift_q <= norm_shift_i;
  end

  // NORMALIZE SHIFT AND SATURATION
  logic        [     ShiftW-1:0] shift;
  logic signed [     RoundW-1:0] shifted;
  logic        [BeamSampleW-1:0] beam_d;
  logic        [BeamSampleW-1:0] beam_q;
  logic        [      WsumW-1:0] wsum_out_q;
  logic                          out_data;

  assign out_data = valid_q[SumLat-2] && tag_q[SumLat-2].kind == SlotData;
  assign shift = ShiftW'(BeamFracW) + ShiftW'(norm_shift_q);
  assign shifted = rounded_q >>> shift;

  always_comb begin
    if (!out_data) begin
      beam_d = '0;
    end else if (shifted > BeamMax) begin
      beam_d = BeamMax[BeamSampleW-1:0];
    end else if (shifted < BeamMin) begin
      beam_d = BeamMin[BeamSampleW-1:0];
    end else begin
      beam_d = shifted[BeamSampleW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_q     <= '0;
      wsum_out_q <= '0;
    end else begin
      beam_q     <= beam_d;
      wsum_out_q <= out_data ? wsum_q[WsumDelay-1] : '0;
    end
  end

  assign beam_valid_o = valid_q[SumLat-1];
  assign beam_tag_o   = tag_q[SumLat-1];
  assign beam_o       = beam_q;
  assign beam_wsum_o  = wsum_out_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(sum_nch_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(sum_read_latency_a, ChanRdLat >= 2)
  `NPA_ASSERT_INIT(sum_tree_width_a, ProdW + TreeLat <= TreeW)
  `NPA_ASSERT_INIT(sum_wsum_width_a, NCH * (2 ** WeightW - 1) < 2 ** WsumW && WsumDelay >= 1)
  `NPA_ASSERT(window_meets_tag_a,
              win_valid_i == (valid_q[WindowStage] && tag_q[WindowStage].kind == SlotData))
  `NPA_ASSERT(marker_zero_a,
              beam_valid_o && beam_tag_o.kind != SlotData |-> beam_o == '0 && beam_wsum_o == '0)
  `NPA_ASSERT(wsum_known_a, beam_valid_o |-> !$isunknown(beam_wsum_o))
  `NPA_ASSERT_KNOWN(beam_valid_known_a, beam_valid_o)
  `NPA_ASSERT_KNOWN(beam_tag_known_a, beam_tag_o)
  `NPA_ASSERT(beam_known_a, beam_valid_o |-> !$isunknown(beam_o))
  `NPA_COVER(beam_clip_high_c, out_data && shifted > BeamMax)
  `NPA_COVER(beam_clip_low_c, out_data && shifted < BeamMin)
  `NPA_COVER(marker_c, beam_valid_o && beam_tag_o.kind != SlotData)

`ifndef SYNTHESIS
  // Reference weight sum, carried beside the tag pipeline
  logic [WsumW-1:0] wsum_ref_q[SumLat];
  logic [WsumW-1:0] wsum_ref;

  always_comb begin
    wsum_ref = '0;
    for (int lane = 0; lane < NCH; lane++) begin
      wsum_ref += WsumW'(dg_weight_i[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    wsum_ref_q[0] <= wsum_ref;
    for (int stage = 1; stage < SumLat; stage++) begin
      wsum_ref_q[stage] <= wsum_ref_q[stage-1];
    end
  end

  `NPA_ASSERT(wsum_aligned_a,
              beam_valid_o && beam_tag_o.kind == SlotData |-> beam_wsum_o == wsum_ref_q[SumLat-1])
`endif

endmodule
