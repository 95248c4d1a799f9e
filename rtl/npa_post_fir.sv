// 64-tap FIR over interleaved beams with mirrored-pair pre-adders and a pipelined adder tree.
`include "npa_assert.svh"

module npa_post_fir
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM  = 4,
    parameter int unsigned SIDE_W = 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic        [    FirHalf-1:0][CoefW-1:0] coef_a_i,
    input  logic        [    FirHalf-1:0][CoefW-1:0] coef_b_i,
    input  logic                                     valid_i,
    input  logic                                     shift_i,
    input  logic signed [BeamSampleW-1:0]            sample_i,
    input  logic        [     SIDE_W-1:0]            side_i,
    output logic                                     valid_o,
    output logic signed [BeamSampleW-1:0]            sample_o,
    output logic        [     SIDE_W-1:0]            side_o
);

  localparam int unsigned LineLen = (FirTaps - 1) * NBEAM + 1;
  localparam int unsigned PairW = BeamSampleW + 1;
  localparam int unsigned TermW = PairW + CoefW;
  localparam int unsigned Levels = $clog2(FirTaps);
  localparam int unsigned SumW = TermW + Levels;
  localparam int unsigned FracBits = 15;
  localparam int unsigned ScaledW = SumW - FracBits;
  localparam int unsigned CoefLowW = CoefW / 2;
  localparam int unsigned CoefHighW = CoefW - CoefLowW;
  localparam int unsigned TreeStart = 4;
  localparam int unsigned RoundStage = TreeStart + Levels;
  localparam int unsigned Latency = RoundStage + 2;

  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (FracBits - 1);
  localparam logic signed [ScaledW-1:0] SatMax = ScaledW'((64'sd1 <<< (BeamSampleW - 1)) - 1);
  localparam logic signed [ScaledW-1:0] SatMin = -SatMax - ScaledW'(1);

  // CONTROL PIPELINE
  logic              valid_q[Latency];
  logic [SIDE_W-1:0] side_q [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < Latency; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= side_i;
    for (int s = 1; s < Latency; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // DELAY LINE
  // Entry k * NBEAM holds x[n-k] of the beam that has just shifted in.
  logic signed [BeamSampleW-1:0] line_q[LineLen];

  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      line_q[0] <= sample_i;
      for (int k = 1; k < LineLen; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end
  end

  // PRE-ADDERS
  logic signed [PairW-1:0] pair_sum_q [FirHalf];
  logic signed [PairW-1:0] pair_diff_q[FirHalf];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int j = 0; j < FirHalf; j++) begin
        pair_sum_q[j]  <= PairW'(line_q[j*NBEAM]) + PairW'(line_q[(FirTaps-1-j)*NBEAM]);
        pair_diff_q[j] <= PairW'(line_q[j*NBEAM]) - PairW'(line_q[(FirTaps-1-j)*NBEAM]);
      end
    end
  end

  // COEFFICIENT COPIES
  // Each multiplier pair reads its own registered copy of the coefficient, so the wire from
  // the shadow registers ends at a register. The coefficients change only at a commit, which
  // waits for the unit to be idle, so no sample meets a stale copy.
  logic [CoefW-1:0] coef_a_q[FirHalf];
  logic [CoefW-1:0] coef_b_q[FirHalf];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < FirHalf; j++) begin
      coef_a_q[j] <= coef_a_i[j];
      coef_b_q[j] <= coef_b_i[j];
    end
  end

  // PARTIAL PRODUCTS
  // Each product is split at the middle of the coefficient, an unsigned low part and a
  // signed high part, and summed in the next stage.
  logic signed [PairW+CoefLowW:0]    low_q [FirTaps];
  logic signed [PairW+CoefHighW-1:0] high_q[FirTaps];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int j = 0; j < FirHalf; j++) begin
        low_q[j] <= pair_sum_q[j] * $signed({1'b0, coef_a_q[j][CoefLowW-1:0]});
        high_q[j] <= pair_sum_q[j] * $signed(coef_a_q[j][CoefW-1:CoefLowW]);
        low_q[FirHalf+j] <= pair_diff_q[j] * $signed({1'b0, coef_b_q[j][CoefLowW-1:0]});
        high_q[FirHalf+j] <= pair_diff_q[j] * $signed(coef_b_q[j][CoefW-1:CoefLowW]);
      end
    end
  end

  // PRODUCTS
  logic signed [TermW-1:0] term_q[FirTaps];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int k = 0; k < FirTaps; k++) begin
        term_q[k] <= (TermW'(high_q[k]) <<< CoefLowW) + TermW'(low_q[k]);
      end
    end
  end

  // ADDER TREE
  // Level l occupies tree_q[FirTaps - (FirTaps >> (l - 1)) +: FirTaps >> l].
  logic signed [SumW-1:0] tree_q[FirTaps-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[TreeStart-1]) begin
      for (int k = 0; k < FirHalf; k++) begin
        tree_q[k] <= SumW'(term_q[2*k]) + SumW'(term_q[2*k+1]);
      end
    end
    for (int l = 2; l <= Levels; l++) begin
      if (valid_q[TreeStart+l-2]) begin
        for (int k = 0; k < (FirTaps >> l); k++) begin
          tree_q[FirTaps-(FirTaps>>(l-1))+k] <= tree_q[FirTaps-(FirTaps>>(l-2))+2*k]
              + tree_q[FirTaps-(FirTaps>>(l-2))+2*k+1];
        end
      end
    end
  end

  // ROUND AND SATURATE
  logic signed [    ScaledW-1:0] scaled_q;
  logic signed [BeamSampleW-1:0] result_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[RoundStage-1]) begin
      scaled_q <= ScaledW'((tree_q[FirTaps-2] + RoundHalf) >>> FracBits);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[RoundStage]) begin
      if (scaled_q > SatMax) begin
        result_q <= BeamSampleW'(SatMax);
      end else if (scaled_q < SatMin) begin
        result_q <= BeamSampleW'(SatMin);
      end else begin
        result_q <= BeamSampleW'(scaled_q);
      end
    end
  end

  assign valid_o  = valid_q[Latency-1];
  assign sample_o = result_q;
  assign side_o   = side_q[Latency-1];

  // ASSERTIONS
  `NPA_ASSERT_INIT(fir_nbeam_a, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT_INIT(fir_taps_a, FirTaps == 2 * FirHalf && (FirTaps & (FirTaps - 1)) == 0)
  `NPA_ASSERT(fir_shift_valid_a, shift_i |-> valid_i)
  `NPA_ASSERT_KNOWN(fir_valid_known_a, valid_o)

endmodule
