// Shift-and-add multiplier for the start values of a shot, one multiplier bit per cycle.
`include "npa_assert.svh"

module npa_tfm_dgen_mul #(
    parameter int unsigned A_W      = 16,
    parameter int unsigned B_W      = 16,
    parameter bit          SIGNED_A = 1'b0,
    parameter int unsigned P_W      = A_W + B_W
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           start_i,
    input  logic [A_W-1:0] multiplicand_i,
    input  logic [B_W-1:0] multiplier_i,
    output logic [P_W-1:0] product_o
);

  // The product is final at most B_W cycles after start_i, once the multiplier has run out.
  logic [P_W-1:0] multiplicand_q;
  logic [B_W-1:0] multiplier_q;
  logic [P_W-1:0] product_q;
  logic [P_W-1:0] multiplicand_wide;

  if (SIGNED_A) begin : g_signed
    assign multiplicand_wide = P_W'($signed(multiplicand_i));
  end else begin : g_unsigned
    assign multiplicand_wide = P_W'(multiplicand_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplier_q <= '0;
    end else if (start_i) begin
      multiplier_q <= multiplier_i;
    end else begin
      multiplier_q <= multiplier_q >> 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      multiplicand_q <= multiplicand_wide;
      product_q      <= '0;
    end else if (multiplier_q != '0) begin
      multiplicand_q <= multiplicand_q << 1;
      if (multiplier_q[0]) begin
        product_q <= product_q + multiplicand_q;
      end
    end
  end

  assign product_o = product_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(dgen_mul_width_a, P_W >= A_W && P_W <= A_W + B_W + 1)
  `NPA_ASSERT_KNOWN(dgen_mul_multiplier_known_a, multiplier_q)

endmodule
