// Antisymmetric Hilbert FIR of 4 N_H - 1 taps with the in-phase centre tap.
`include "npa_assert.svh"

module npa_post_hilbert
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned SIDE_W         = 1
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic        [hil_coefs(CLK_PER_SAMPLE)-1:0][CoefW-1:0] coef_i,
    input  logic                                                   valid_i,
    input  logic                                                   shift_i,
    input  logic signed [              BeamSampleW-1:0]            sample_i,
    input  logic        [                   SIDE_W-1:0]            side_i,
    output logic                                                   valid_o,
    output logic signed [              BeamSampleW-1:0]            inphase_o,
    output logic signed [              BeamSampleW-1:0]            quadrature_o,
    output logic        [                   SIDE_W-1:0]            side_o
);

  localparam int unsigned HilCoefs = hil_coefs(CLK_PER_SAMPLE);
  localparam int unsigned HilDelay = hil_delay(CLK_PER_SAMPLE);
  localparam int unsigned HilTaps = 2 * HilDelay + 1;
  localparam int unsigned LineLen = (HilTaps - 1) * NBEAM + 1;
  localparam int unsigned PairW = BeamSampleW + 1;
  localparam int unsigned TermW = PairW + CoefW;
  localparam int unsigned Levels = $clog2(HilCoefs);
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
  logic signed [BeamSampleW-1:0] line_q[LineLen];

  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      line_q[0] <= sample_i;
      for (int k = 1; k < LineLen; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end
  end

  // IN-PHASE DELAY
  logic signed [BeamSampleW-1:0] inphase_q[1:Latency-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      inphase_q[1] <= line_q[HilDelay*NBEAM];
    end
    for (int s = 2; s < Latency; s++) begin
      if (valid_q[s-1]) begin
        inphase_q[s] <= inphase_q[s-1];
      end
    end
  end

  // PRE-SUBTRACTORS
  // Coefficient k weighs the taps HilDelay + 1 + 2k and HilDelay - 1 - 2k samples back.
  logic signed [PairW-1:0] pair_diff_q[HilCoefs];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int k = 0; k < HilCoefs; k++) begin
        pair_diff_q[k] <= PairW'(line_q[(HilDelay+1+2*k)*NBEAM])
            - PairW'(line_q[(HilDelay-1-2*k)*NBEAM]);
      end
    end
  end

  // COEFFICIENT COPIES
  // Each multiplier pair reads its own registered copy of the coefficient. The coefficients
  // change only at a commit, which waits for the unit to be idle, so no sample meets a stale
  // copy.
  logic [CoefW-1:0] coef_q[HilCoefs];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < HilCoefs; k++) begin
      coef_q[k] <= coef_i[k];
    end
  end

  // PARTIAL PRODUCTS
  // Split at the middle of the coefficient, as in the FIR.
  logic signed [PairW+CoefLowW:0]    low_q [HilCoefs];
  logic signed [PairW+CoefHighW-1:0] high_q[HilCoefs];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int k = 0; k < HilCoefs; k++) begin
        low_q[k]  <= pair_diff_q[k] * $signed({1'b0, coef_q[k][CoefLowW-1:0]});
        high_q[k] <= pair_diff_q[k] * $signed(coef_q[k][CoefW-1:CoefLowW]);
      end
    end
  end

  // PRODUCTS
  logic signed [TermW-1:0] term_q[HilCoefs];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int k = 0; k < HilCoefs; k++) begin
        term_q[k] <= (TermW'(high_q[k]) <<< CoefLowW) + TermW'(low_q[k]);
      end
    end
  end

  // ADDER TREE
  logic signed [SumW-1:0] tree_q[HilCoefs-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[TreeStart-1]) begin
      for (int k = 0; k < HilCoefs / 2; k++) begin
        tree_q[k] <= SumW'(term_q[2*k]) + SumW'(term_q[2*k+1]);
      end
    end
    for (int l = 2; l <= Levels; l++) begin
      if (valid_q[TreeStart+l-2]) begin
        for (int k = 0; k < (HilCoefs >> l); k++) begin
          tree_q[HilCoefs-(HilCoefs>>(l-1))+k] <= tree_q[HilCoefs-(HilCoefs>>(l-2))+2*k]
              + tree_q[HilCoefs-(HilCoefs>>(l-2))+2*k+1];
        end
      end
    end
  end

  // ROUND AND SATURATE
  logic signed [    ScaledW-1:0] scaled_q;
  logic signed [BeamSampleW-1:0] result_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[RoundStage-1]) begin
      scaled_q <= ScaledW'((tree_q[HilCoefs-2] + RoundHalf) >>> FracBits);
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

  assign valid_o      = valid_q[Latency-1];
  assign inphase_o    = inphase_q[Latency-1];
  assign quadrature_o = result_q;
  assign side_o       = side_q[Latency-1];

  // ASSERTIONS
  `NPA_ASSERT_INIT(hil_nbeam_a, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT_INIT(hil_cps_a, CLK_PER_SAMPLE >= 2 && CLK_PER_SAMPLE <= 8)
  `NPA_ASSERT_INIT(hil_taps_a, HilCoefs == (HilDelay + 1) / 2 && (HilCoefs & (HilCoefs - 1)) == 0)
  `NPA_ASSERT(hil_shift_valid_a, shift_i |-> valid_i)
  `NPA_ASSERT_KNOWN(hil_valid_known_a, valid_o)

endmodule
