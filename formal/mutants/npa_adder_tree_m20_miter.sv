// Miter of npa_adder_tree against its mutant m20, with every output compared from reset.
module npa_adder_tree_m20_miter #(
    parameter int unsigned N = 64,
    parameter int unsigned W_IN = 29,
    parameter int unsigned W_OUT = 36
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0][W_IN-1:0] in_i
);

  // OUTPUTS OF BOTH COPIES
  logic [W_OUT-1:0] original_sum;
  logic [W_OUT-1:0] mutant_sum;

  npa_adder_tree #(
      .N(N),
      .W_IN(W_IN),
      .W_OUT(W_OUT)
  ) u_original (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i),
      .sum_o (original_sum)
  );

  npa_adder_tree_m20 #(
      .N(N),
      .W_IN(W_IN),
      .W_OUT(W_OUT)
  ) u_mutant (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (in_i),
      .sum_o (mutant_sum)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // EQUAL OUTPUTS
  logic [0:0] same;

  assign same[0] = original_sum == mutant_sum;

  always_comb begin
    assert (&same);
  end

endmodule
