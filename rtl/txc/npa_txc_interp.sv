// Weighted 4-tap cubic interpolation of one element's sample stream, rounded and saturated.
`include "npa_assert.svh"

module npa_txc_interp
  import npa_txc_pkg::*;
  import npa_interp_pkg::*;
#(
    parameter int unsigned DAC_W = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // SHOT
    input logic                         fire_i,
    input logic        [           3:0] phase_i,   // of the next entry, taken with fire_i
    input logic signed [TxcWeightW-1:0] weight_i,  // of the next entry, taken with fire_i
    input logic                         abort_i,

    // SAMPLE STREAM
    input logic                    sample_valid_i,
    input logic signed [DAC_W-1:0] sample_i,

    // WORDS
    output logic signed [DAC_W-1:0] word_o,
    output logic                    clip_o
);

  // The largest coefficient magnitude is 2^14, so a coefficient times any 11-bit weight fits
  // in 25 signed bits.
  localparam int unsigned FoldW = InterpCoefW - 1 + TxcWeightW - 1;
  localparam int unsigned ProdW = FoldW + DAC_W;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned FracW = TxcProductShift;
  localparam int unsigned ScaledW = SumW - FracW;
  localparam int unsigned Stages = 5;  // window, product, pair, sum, scaled

  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (FracW - 1);
  localparam logic signed [ScaledW-1:0] WordMax = ScaledW'((1 << (DAC_W - 1)) - 1);
  localparam logic signed [ScaledW-1:0] WordMin = -WordMax;

  // FOLD
  // The four coefficient times weight products of the shot are formed one per cycle after
  // the fire, with one multiplier. They are complete four cycles after the fire, before the
  // first product stage of the shot needs them.
  logic                          folding_q;
  logic        [            1:0] fold_step_q;
  logic        [            3:0] phase_q;
  logic signed [ TxcWeightW-1:0] weight_q;
  logic signed [InterpCoefW-1:0] fold_coef;
  logic signed [      FoldW-1:0] fold_q      [InterpTaps];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      folding_q   <= 1'b0;
      fold_step_q <= '0;
    end else if (fire_i) begin
      folding_q   <= 1'b1;
      fold_step_q <= '0;
    end else if (folding_q) begin
      folding_q   <= (fold_step_q != 2'd3);
      fold_step_q <= fold_step_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      phase_q  <= phase_i;
      weight_q <= weight_i;
    end
  end

  assign fold_coef = InterpCoef[phase_q][fold_step_q];

  always_ff @(posedge clk_i) begin
    if (folding_q) begin
      fold_q[fold_step_q] <= FoldW'(fold_coef) * FoldW'(weight_q);
    end
  end

  // VALID PIPELINE
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], sample_valid_i};
    end
  end

  // SAMPLE WINDOW
  // Entry 0 holds s[n+1] and entry 3 holds s[n-2] for word n. The window shifts every cycle
  // and takes zeros between streams, so it starts every shot cleared.
  logic signed [DAC_W-1:0] window_q[InterpTaps];

  always_ff @(posedge clk_i) begin
    window_q[0] <= sample_valid_i ? sample_i : '0;
    for (int tap = 1; tap < InterpTaps; tap++) begin
      window_q[tap] <= window_q[tap-1];
    end
  end

  // PRODUCTS
  logic signed [ProdW-1:0] prod_q[InterpTaps];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < InterpTaps; k++) begin
      prod_q[k] <= ProdW'(fold_q[k]) * ProdW'(window_q[InterpTaps-1-k]);
    end
  end

  // SUM
  logic signed [SumW-1:0] pair_q[2];
  logic signed [SumW-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    pair_q[0] <= SumW'(prod_q[0]) + SumW'(prod_q[1]);
    pair_q[1] <= SumW'(prod_q[2]) + SumW'(prod_q[3]);
    sum_q     <= pair_q[0] + pair_q[1];
  end

  // ROUND AND SATURATE
  // Half up on the full-precision sum, then to the symmetric range of the DAC word.
  logic signed [ScaledW-1:0] scaled_q;
  logic signed [  DAC_W-1:0] word_q;
  logic                      clip_q;
  logic                      high;
  logic                      low;

  always_ff @(posedge clk_i) begin
    scaled_q <= ScaledW'((sum_q + RoundHalf) >>> FracW);
  end

  assign high = (scaled_q > WordMax);
  assign low  = (scaled_q < WordMin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      clip_q <= 1'b0;
    end else if (abort_i || !valid_q[Stages-1]) begin
      word_q <= '0;
      clip_q <= 1'b0;
    end else begin
      clip_q <= high || low;
      if (high) begin
        word_q <= DAC_W'(WordMax);
      end else if (low) begin
        word_q <= DAC_W'(WordMin);
      end else begin
        word_q <= DAC_W'(scaled_q);
      end
    end
  end

  assign word_o = word_q;
  assign clip_o = clip_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(interp_dac_w_a, DAC_W >= 8 && DAC_W <= 14)
  `NPA_ASSERT(interp_fold_ready_a, sample_valid_i |-> !folding_q)
  `NPA_ASSERT(interp_fire_idle_a, fire_i |-> !sample_valid_i && valid_q == '0)
  `NPA_ASSERT_KNOWN(interp_word_known_a, {word_o, clip_o})

endmodule
