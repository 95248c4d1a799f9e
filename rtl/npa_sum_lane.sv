// One channel of the fractional-delay interpolator and apodization multiply.
`include "npa_assert.svh"

module npa_sum_lane
  import npa_pkg::*;
  import npa_interp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [    PhaseW-1:0]              phase_i,   // one cycle ahead of window_i
    input  logic [InterpTaps-1:0][SampleW-1:0] window_i,
    input  logic [   WeightW-1:0]              weight_i,
    output logic [     ProdW-1:0]              product_o
);

  localparam int unsigned LaneLat = 4;
  localparam int unsigned TapProdW = InterpCoefW + SampleW;
  localparam int unsigned PairW = TapProdW + 1;
  localparam int unsigned TapSumW = PairW + 1;
  localparam int unsigned CoefFracW = 12;
  localparam int unsigned WeightDelay = LaneLat - 1;

  localparam logic signed [TapProdW-1:0] TapRound = TapProdW'(1) <<< (CoefFracW - 1);

  // COEFFICIENT LOOKUP
  logic signed [InterpTaps-1:0][InterpCoefW-1:0] coef_q;

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < InterpTaps; tap++) begin
      coef_q[tap] <= InterpCoef[phase_i][tap];
    end
  end

  // TAP PRODUCTS
  // The rounding constant of the interpolator rides on tap 0, inside its multiplier.
  logic signed [TapProdW-1:0] tap_product_q[InterpTaps];

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < InterpTaps; tap++) begin
      tap_product_q[tap] <= TapProdW'($signed(coef_q[tap])) * TapProdW'($signed(window_i[tap])) +
          (tap == 0 ? TapRound : '0);
    end
  end

  // TAP SUM
  logic signed [PairW-1:0] pair_q[2];
  logic signed [TapSumW-1:0] tap_sum_q;

  always_ff @(posedge clk_i) begin
    pair_q[0] <= PairW'(tap_product_q[0]) + PairW'(tap_product_q[1]);
    pair_q[1] <= PairW'(tap_product_q[2]) + PairW'(tap_product_q[3]);
    tap_sum_q <= TapSumW'(pair_q[0]) + TapSumW'(pair_q[1]);
  end

  // WEIGHT MULTIPLY
  // The tap sum stays below 2^30 in magnitude for every phase, so bits 30:12 hold v exactly.
  logic signed [    InterpW-1:0]              interp;
  logic        [WeightDelay-1:0][WeightW-1:0] weight_q;
  logic signed [      ProdW-1:0]              product_q;

  assign interp = tap_sum_q[CoefFracW+:InterpW];

  always_ff @(posedge clk_i) begin
    weight_q  <= {weight_q[WeightDelay-2:0], weight_i};
    product_q <= ProdW'(interp) * ProdW'($signed({1'b0, weight_q[WeightDelay-1]}));
  end

  assign product_o = product_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(lane_widths_a, InterpW + WeightW == ProdW && InterpTaps == 4)
  `NPA_ASSERT(
      interp_range_a, $isunknown(tap_sum_q)
      || tap_sum_q[TapSumW-1:CoefFracW+InterpW-1] == '0 || tap_sum_q[TapSumW-1:CoefFracW+InterpW-1] == '1)

endmodule
