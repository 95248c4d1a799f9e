// One receive lane of the pixel sum: linear interpolation of I and Q and the receive weight.
`include "npa_assert.svh"

module npa_tfm_sum_lane
  import npa_tfm_pkg::*;
#(
    localparam int unsigned WindowWords = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [PhaseW-1:0]            phase_i,
    input  logic                         active_i,
    input  logic [WindowWords-1:0][SampleW-1:0] window_i,  // I_k, Q_k, I_k+1, Q_k+1
    input  logic [WeightW-1:0]           weight_i,
    output logic [LaneW-1:0]             term_i_o,
    output logic [LaneW-1:0]             term_q_o
);

  localparam int unsigned Parts = 2;
  localparam int unsigned TapW = PhaseW + 1;
  localparam int unsigned TapProdW = SampleW + TapW;
  localparam int unsigned WeightedW = InterpW + WeightW + 1;
  localparam int unsigned RoundShift = 14;
  localparam int unsigned ActiveDelay = 4;
  localparam int unsigned WeightLowW = WeightW / 2;
  localparam int unsigned WeightHighW = WeightW - WeightLowW;
  localparam int unsigned PartProdW = InterpW + WeightHighW;

  localparam logic signed [WeightedW-1:0] Round = WeightedW'(1) <<< (RoundShift - 1);
  localparam logic [TapW-1:0] Unity = TapW'(1) << PhaseW;

  // INPUT REGISTERS
  logic        [           PhaseW-1:0]              phase_q;
  logic        [WindowWords-1:0][SampleW-1:0]       window_q;
  logic        [      ActiveDelay-1:0]              active_q;

  always_ff @(posedge clk_i) begin
    phase_q  <= phase_i;
    window_q <= window_i;
    active_q <= {active_q[ActiveDelay-2:0], active_i};
  end

  // TAP PRODUCTS
  // Part 0 is I and part 1 is Q, sample k in the low half of the window.
  logic [TapW-1:0] near_tap;
  logic [TapW-1:0] far_tap;
  logic signed [TapProdW-1:0] near_q[Parts];
  logic signed [TapProdW-1:0] far_q[Parts];

  assign near_tap = Unity - TapW'(phase_q);
  assign far_tap  = TapW'(phase_q);

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < Parts; part++) begin
      near_q[part] <= TapProdW'($signed(window_q[part])) * $signed({1'b0, near_tap});
      far_q[part]  <= TapProdW'($signed(window_q[Parts+part])) * $signed({1'b0, far_tap});
    end
  end

  // INTERPOLATED SAMPLE
  logic signed [InterpW-1:0] interp_q[Parts];

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < Parts; part++) begin
      interp_q[part] <= InterpW'(near_q[part]) + InterpW'(far_q[part]);
    end
  end

  // RECEIVE WEIGHT
  // The weights change only at a commit, which waits until no pixel is in flight,
  // so one copy of the weight beside the multipliers serves every stage.
  logic [WeightW-1:0] weight_q;

  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
  end

  // PARTIAL PRODUCTS
  // The product is split at the middle of the weight and summed with the rounding.
  logic signed [PartProdW-1:0] low_q [Parts];
  logic signed [PartProdW-1:0] high_q[Parts];

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < Parts; part++) begin
      low_q[part]  <= PartProdW'(interp_q[part]) * $signed({1'b0, weight_q[WeightLowW-1:0]});
      high_q[part] <= PartProdW'(interp_q[part]) * $signed({1'b0, weight_q[WeightW-1:WeightLowW]});
    end
  end

  // ROUNDING AND APERTURE
  logic signed [WeightedW-1:0] weighted[Parts];
  logic signed [WeightedW-1:0] rounded[Parts];
  logic signed [LaneW-1:0] term_q[Parts];

  always_comb begin
    for (int part = 0; part < Parts; part++) begin
      weighted[part] = (WeightedW'(high_q[part]) <<< WeightLowW) + WeightedW'(low_q[part]);
      rounded[part]  = (weighted[part] + Round) >>> RoundShift;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < Parts; part++) begin
      term_q[part] <= active_q[ActiveDelay-1] ? LaneW'(rounded[part]) : '0;
    end
  end

  assign term_i_o = term_q[0];
  assign term_q_o = term_q[1];

  // ASSERTIONS
  `NPA_ASSERT_INIT(lane_widths_a, TapProdW <= InterpW && InterpW + WeightW + 1 <= WeightedW
                   && PartProdW <= WeightedW)
  // The rounded term must fit the lane width for every sample, phase and weight.
  `NPA_ASSERT(term_fits_a, $isunknown({rounded[0], rounded[1]})
              || ((&rounded[0][WeightedW-1:LaneW-1] || ~|rounded[0][WeightedW-1:LaneW-1])
                  && (&rounded[1][WeightedW-1:LaneW-1] || ~|rounded[1][WeightedW-1:LaneW-1])))

endmodule
