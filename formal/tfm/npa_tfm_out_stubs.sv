// Two-stage stand-in for the square root that delays valid and side and leaves the root free.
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

  logic              valid_q;
  logic [SIDE_W-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    side_q <= side_i;
    side_o <= side_q;
  end

  logic unused_radicand;
  assign unused_radicand = ^radicand_i;

endmodule
