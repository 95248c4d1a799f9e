// Pipelined exact integer square root, one root bit per stage.
`include "npa_assert.svh"

module npa_isqrt #(
    parameter int unsigned IN_W   = 44,
    parameter int unsigned SIDE_W = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [  IN_W-1:0] radicand_i,
    input  logic [SIDE_W-1:0] side_i,
    output logic              valid_o,
    output logic [IN_W/2-1:0] root_o,
    output logic [SIDE_W-1:0] side_o
);

  localparam int unsigned RootW = IN_W / 2;

  // Stage s decides root bit RootW-1-s from the next two radicand bits. Its remainder stays
  // below 2 * root + 1, so it needs one bit more than the partial root. Stage widths grow by
  // one bit each, and the last stage keeps neither remainder nor radicand bits.
  for (genvar s = 0; s < RootW; s++) begin : g_stage
    localparam bit Last = (s == RootW - 1);
    localparam int unsigned RestW = IN_W - 2 * (s + 1);

    logic              valid_q;
    logic [SIDE_W-1:0] side_q;
    logic [       s:0] root_q;
    logic              in_valid;
    logic [SIDE_W-1:0] in_side;
    logic [       1:0] in_pair;
    logic [     s+2:0] shifted;
    logic [     s+1:0] trial;
    logic              fits;
    logic [       s:0] next_root;

    // STAGE INPUTS
    if (s == 0) begin : g_head
      assign in_valid = valid_i;
      assign in_side  = side_i;
      assign in_pair  = radicand_i[IN_W-1-:2];
      assign shifted  = {1'b0, in_pair};
      assign trial    = 2'b01;
      assign next_root = fits;
    end else begin : g_body
      assign in_valid = g_stage[s-1].valid_q;
      assign in_side  = g_stage[s-1].side_q;
      assign in_pair  = g_stage[s-1].g_keep.rest_q[IN_W-2*s-1-:2];
      assign shifted  = {g_stage[s-1].g_keep.rem_q, in_pair};
      assign trial    = {g_stage[s-1].root_q, 2'b01};
      assign next_root = {g_stage[s-1].root_q, fits};
    end

    assign fits = shifted >= {1'b0, trial};

    // ROOT BIT
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= in_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid) begin
        side_q <= in_side;
        root_q <= next_root;
      end
    end

    // REMAINDER AND RADICAND
    if (!Last) begin : g_keep
      logic [s+1:0] reduced;
      logic [s+1:0] rem_q;
      logic [RestW-1:0] rest_in;
      logic [RestW-1:0] rest_q;

      assign reduced = shifted[s+1:0] - trial;

      if (s == 0) begin : g_first
        assign rest_in = radicand_i[RestW-1:0];
      end else begin : g_next
        assign rest_in = g_stage[s-1].g_keep.rest_q[RestW-1:0];
      end

      always_ff @(posedge clk_i) begin
        if (in_valid) begin
          rem_q  <= fits ? reduced : shifted[s+1:0];
          rest_q <= rest_in;
        end
      end
    end
  end

  assign valid_o = g_stage[RootW-1].valid_q;
  assign root_o  = g_stage[RootW-1].root_q;
  assign side_o  = g_stage[RootW-1].side_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(isqrt_width_a, IN_W >= 4 && IN_W % 2 == 0 && IN_W <= 62)
`ifndef SYNTHESIS
  logic [IN_W-1:0] radicand_seen_q[RootW];
  logic [IN_W+1:0] root_square;
  logic [IN_W+1:0] next_square;
  logic [IN_W+1:0] radicand_seen;

  always_ff @(posedge clk_i) begin
    radicand_seen_q[0] <= radicand_i;
    for (int s = 1; s < RootW; s++) begin
      radicand_seen_q[s] <= radicand_seen_q[s-1];
    end
  end

  assign root_square   = (IN_W + 2)'(root_o) * (IN_W + 2)'(root_o);
  assign next_square   = root_square + ((IN_W + 2)'(root_o) << 1) + (IN_W + 2)'(1);
  assign radicand_seen = (IN_W + 2)'(radicand_seen_q[RootW-1]);

  // Roll-in slots of the first record after reset carry unknown samples, which are never used.
  `NPA_ASSERT(isqrt_exact_a, valid_o && !$isunknown(radicand_seen)
                             |-> root_square <= radicand_seen && radicand_seen < next_square)
`endif
  `NPA_ASSERT_KNOWN(isqrt_valid_known_a, valid_o)

endmodule
