// Pixel sum of one shot: every lane's weighted term, two adder trees and the transmit weight.
`include "npa_assert.svh"

module npa_tfm_sum
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH = 64,

    localparam int unsigned TreeW = tree_width(NCH)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                               in_valid_i,
    input  logic       [NCH-1:0][PhaseW-1:0]   phase_i,
    input  logic       [NCH-1:0]               active_i,
    input  pixel_tag_t                         tag_i,
    input  logic       [NCH-1:0][RowW/2-1:0]   win_i,
    input  logic       [NCH-1:0][WeightW-1:0]  rx_weight_i,
    input  logic       [NCH-1:0][WeightW-1:0]  tx_weight_i,
    input  shot_t                              shot_i,
    output logic                               out_valid_o,
    output logic       [TreeW-1:0]             out_i_o,
    output logic       [TreeW-1:0]             out_q_o,
    output pixel_tag_t                         tag_o
);

  localparam int unsigned LaneLat = 5;
  localparam int unsigned TreeLat = (NCH > 1) ? $clog2(NCH) : 0;
  localparam int unsigned WeightLat = 2;
  localparam int unsigned SumLat = LaneLat + TreeLat + WeightLat;
  localparam int unsigned TxProdW = TreeW + WeightW + 1;
  localparam int unsigned TxShift = 10;

  localparam logic signed [TxProdW-1:0] TxRound = TxProdW'(1) <<< (TxShift - 1);

  // LANES
  logic [NCH-1:0][LaneW-1:0] term_i;
  logic [NCH-1:0][LaneW-1:0] term_q;

  for (genvar lane = 0; lane < NCH; lane++) begin : g_lane
    npa_tfm_sum_lane u_lane (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .phase_i (phase_i[lane]),
        .active_i(active_i[lane]),
        .window_i(win_i[lane]),
        .weight_i(rx_weight_i[lane]),
        .term_i_o(term_i[lane]),
        .term_q_o(term_q[lane])
    );
  end

  // ADDER TREES
  logic signed [TreeW-1:0] sum_i;
  logic signed [TreeW-1:0] sum_q;

  npa_adder_tree #(
      .N    (NCH),
      .W_IN (LaneW),
      .W_OUT(TreeW)
  ) u_tree_i (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (term_i),
      .sum_o (sum_i)
  );

  npa_adder_tree #(
      .N    (NCH),
      .W_IN (LaneW),
      .W_OUT(TreeW)
  ) u_tree_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (term_q),
      .sum_o (sum_q)
  );

  // TRANSMIT WEIGHT
  // The shot descriptor is held through processing, so the pick is registered once a cycle.
  logic [WeightW-1:0] tx_pick;
  logic [WeightW-1:0] tx_weight_q;

  always_comb begin
    tx_pick = '0;
    for (int element = 0; element < NCH; element++) begin
      if (shot_i.element == ElemW'(element)) begin
        tx_pick = tx_weight_i[element];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tx_weight_q <= tx_pick;
  end

  logic unused_shot;
  assign unused_shot = ^{shot_i.first, shot_i.last};

  logic signed [TxProdW-1:0] tx_prod_i_q;
  logic signed [TxProdW-1:0] tx_prod_q_q;
  logic signed [TxProdW-1:0] tx_round_i;
  logic signed [TxProdW-1:0] tx_round_q;
  logic signed [TreeW-1:0] out_i_q;
  logic signed [TreeW-1:0] out_q_q;

  always_ff @(posedge clk_i) begin
    tx_prod_i_q <= TxProdW'(sum_i) * $signed({1'b0, tx_weight_q});
    tx_prod_q_q <= TxProdW'(sum_q) * $signed({1'b0, tx_weight_q});
  end

  assign tx_round_i = (tx_prod_i_q + TxRound) >>> TxShift;
  assign tx_round_q = (tx_prod_q_q + TxRound) >>> TxShift;

  always_ff @(posedge clk_i) begin
    out_i_q <= TreeW'(tx_round_i);
    out_q_q <= TreeW'(tx_round_q);
  end

  assign out_i_o = out_i_q;
  assign out_q_o = out_q_q;

  // VALID AND TAG
  logic       [SumLat-1:0] valid_q;
  pixel_tag_t              tag_q   [SumLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SumLat-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int stage = 1; stage < SumLat; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign out_valid_o = valid_q[SumLat-1];
  assign tag_o       = tag_q[SumLat-1];

  // ASSERTIONS
  `NPA_ASSERT_INIT(sum_param_a, NCH >= 2 && NCH <= MaxNch)
  `NPA_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `NPA_ASSERT(element_range_a, in_valid_i |-> 32'(shot_i.element) < NCH)
  `NPA_ASSERT(in_known_a, in_valid_i |-> !$isunknown({phase_i, active_i, tag_i}))
  `NPA_ASSERT(out_known_a, out_valid_o |-> !$isunknown({out_i_o, out_q_o, tag_o}))
  `NPA_ASSERT(tx_fits_a, $isunknown({tx_round_i, tx_round_q})
              || ((&tx_round_i[TxProdW-1:TreeW-1] || ~|tx_round_i[TxProdW-1:TreeW-1])
                  && (&tx_round_q[TxProdW-1:TreeW-1] || ~|tx_round_q[TxProdW-1:TreeW-1])))

endmodule
