// Restoring shift-subtract divider that returns a short quotient, one bit per cycle.
`include "npa_assert.svh"

module npa_gate_div #(
    parameter int unsigned WIDTH  = 28,
    parameter int unsigned QUOT_W = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [ WIDTH-1:0] num_i,
    input  logic [ WIDTH-1:0] den_i,
    output logic              busy_o,
    output logic [QUOT_W-1:0] quot_o
);

  localparam int unsigned StepW = $clog2(QUOT_W + 1);
  localparam logic [StepW-1:0] Steps = StepW'(QUOT_W);

  logic [ StepW-1:0] step_q;
  logic [ WIDTH-1:0] rem_q;
  logic [ WIDTH-1:0] div_q;  // divisor aligned to the next quotient bit
  logic [QUOT_W-1:0] quot_q;
  logic [   WIDTH:0] diff;
  logic              fits;

  assign diff = {1'b0, rem_q} - {1'b0, div_q};
  assign fits = !diff[WIDTH];

  // STEP COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      if (start_i) begin
        step_q <= Steps;
      end else if (step_q != '0) begin
        step_q <= step_q - 1'b1;
      end
    end
  end

  // REMAINDER AND QUOTIENT
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q  <= num_i;
      div_q  <= den_i << (QUOT_W - 1);
      quot_q <= '0;
    end else if (step_q != '0) begin
      if (fits) begin
        rem_q <= diff[WIDTH-1:0];
      end
      div_q  <= div_q >> 1;
      quot_q <= {quot_q[QUOT_W-2:0], fits};
    end
  end

  assign busy_o = step_q != '0;
  assign quot_o = quot_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_div_param, QUOT_W >= 2 && WIDTH > QUOT_W)
  `NPA_ASSERT(a_den_nonzero, start_i |-> den_i != '0)
  `NPA_ASSERT(a_den_aligned, start_i |-> (den_i >> (WIDTH - QUOT_W + 1)) == '0)
  `NPA_ASSERT(a_quot_fits, start_i |-> {{QUOT_W{1'b0}}, num_i} < {den_i, {QUOT_W{1'b0}}})
  `NPA_ASSERT(a_no_restart, start_i |-> !busy_o)
  `NPA_ASSERT_KNOWN(a_busy_known, busy_o)
  `NPA_COVER(c_top_quot, $fell(busy_o) && quot_o[QUOT_W-1])

endmodule
