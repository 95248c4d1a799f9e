// Pipelined exact sum of N signed inputs, one adder level per stage.
`include "npa_assert.svh"

module npa_adder_tree #(
    parameter int unsigned N     = 64,
    parameter int unsigned W_IN  = 29,
    parameter int unsigned W_OUT = 36,

    localparam int unsigned Levels = (N > 1) ? $clog2(N) : 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [    N-1:0][W_IN-1:0] in_i,
    output logic [W_OUT-1:0]           sum_o
);

  function automatic int unsigned level_count(input int unsigned level);
    return (N + (1 << level) - 1) >> level;
  endfunction

  // LEVELS
  // An odd node at the end of a level is passed on alone, which pads the tree with zeros.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = level_count(level);
    localparam int unsigned Width = W_IN + level;

    logic signed [Width-1:0] node[Count];

    if (level == 0) begin : g_inputs
      for (genvar index = 0; index < Count; index++) begin : g_node
        assign node[index] = $signed(in_i[index]);
      end
    end else begin : g_adders
      localparam int unsigned Below = level_count(level - 1);

      for (genvar index = 0; index < Count; index++) begin : g_node
        if (2 * index + 1 < Below) begin : g_pair
          always_ff @(posedge clk_i) begin
            node[index] <= Width'(g_level[level-1].node[2*index])
                           + Width'(g_level[level-1].node[2*index+1]);
          end
        end else begin : g_single
          always_ff @(posedge clk_i) begin
            node[index] <= Width'(g_level[level-1].node[2*index]);
          end
        end
      end
    end
  end

  assign sum_o = W_OUT'(g_level[Levels].node[0]);

  // ASSERTIONS
  `NPA_ASSERT_INIT(tree_width_a, N >= 1 && W_IN >= 1 && W_OUT >= W_IN + Levels)

`ifndef SYNTHESIS
  if (Levels > 0) begin : g_check
    logic [$clog2(Levels+1)-1:0] filled_q;

    function automatic logic signed [W_OUT-1:0] reference_sum(input logic [N-1:0][W_IN-1:0] terms);
      logic signed [W_OUT-1:0] total;
      total = '0;
      for (int index = 0; index < N; index++) begin
        total += W_OUT'($signed(terms[index]));
      end
      return total;
    endfunction

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q <= '0;
      end else if (32'(filled_q) < Levels) begin
        filled_q <= filled_q + 1'b1;
      end
    end

    `NPA_ASSERT(tree_exact_a, 32'(filled_q) < Levels || $isunknown($past(in_i, Levels)
                ) || sum_o == reference_sum($past(in_i, Levels)))
  end
`endif

endmodule
