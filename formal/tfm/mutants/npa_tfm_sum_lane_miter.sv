// Miter of npa_tfm_sum_lane against the mutant named by NPA_MUTANT, with every output compared.
module npa_tfm_sum_lane_miter
  import npa_tfm_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [    PhaseW-1:0]               phase_i,
    input logic                                active_i,
    input logic [RowSamples-1:0][SampleW-1:0]  window_i,
    input logic [   WeightW-1:0]               weight_i
);

  // BOTH COPIES
  logic [LaneW-1:0] original_term_i;
  logic [LaneW-1:0] original_term_q;
  logic [LaneW-1:0] mutant_term_i;
  logic [LaneW-1:0] mutant_term_q;

  npa_tfm_sum_lane u_original (
      .*,
      .term_i_o(original_term_i),
      .term_q_o(original_term_q)
  );

  `NPA_MUTANT u_mutant (
      .*,
      .term_i_o(mutant_term_i),
      .term_q_o(mutant_term_q)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  logic [1:0] same;

  assign same[0] = original_term_i == mutant_term_i;
  assign same[1] = original_term_q == mutant_term_q;

  always_comb begin
    assert (&same);
  end

endmodule
