// Entry pipeline of the delay generator: lateral recurrence, square root and delay bank of one row.
`include "npa_assert.svh"

module npa_tfm_dgen_pipe
  import npa_tfm_pkg::*;
  import npa_tfm_dgen_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // ROW LOAD
    input logic                       load_i,
    input logic signed [LatticeW-1:0] x_start_i,
    input logic        [    XSqW-1:0] x_sq_start_i,
    input logic signed [  XDiffW-1:0] x_diff_start_i,
    input logic        [    ZSqW-1:0] z_sq_i,
    input logic        [     GzW-1:0] gz_i,

    // ENTRY STEP
    input logic              step_i,
    input logic [ StepW-1:0] dx_i,
    input logic [Diff2W-1:0] x_diff2_i,

    // BANK TAPS
    input  logic [             1:0] pitch_shift_i,  // log2 M
    output logic                    shift_o,
    output logic [NCH-1:0][DelayW-1:0] tap_delay_o,
    output logic [NCH-1:0]             tap_aperture_o
);

  localparam int unsigned BankDepth = 4 * (NCH - 1) + 1;

  // LATERAL RECURRENCE
  // Entry i carries X(i) and X(i)^2. A step moves to i + 1 with the second difference 2 DX^2.
  logic signed [LatticeW-1:0] x_q;
  logic        [    XSqW-1:0] x_sq_q;
  logic signed [  XDiffW-1:0] x_diff_q;
  logic        [    ZSqW-1:0] z_sq_q;
  logic        [     GzW-1:0] gz_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x_q      <= x_start_i;
      x_sq_q   <= x_sq_start_i;
      x_diff_q <= x_diff_start_i;
      z_sq_q   <= z_sq_i;
      gz_q     <= gz_i;
    end else if (step_i) begin
      x_q      <= x_q + LatticeW'(dx_i);
      x_sq_q   <= x_sq_q + XSqW'(x_diff_q);
      x_diff_q <= x_diff_q + XDiffW'(x_diff2_i);
    end
  end

  // RADICAND AND LATERAL MAGNITUDE
  logic                 sum_valid_q;
  logic [RadicandW-1:0] radicand_q;
  logic [    XMagW-1:0] x_mag_q;
  logic [      GzW-1:0] sum_gz_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      radicand_q <= RadicandW'(x_sq_q) + RadicandW'(z_sq_q);
      x_mag_q    <= x_q[LatticeW-1] ? XMagW'(-x_q) : XMagW'(x_q);
      sum_gz_q   <= gz_q;
    end
  end

  // APERTURE
  logic                 root_in_valid_q;
  logic [RadicandW-1:0] root_in_q;
  logic                 aperture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_in_valid_q <= 1'b0;
    end else begin
      root_in_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      root_in_q  <= radicand_q;
      aperture_q <= GzW'({x_mag_q, CoordFracW'(0)}) <= sum_gz_q;
    end
  end

  // SQUARE ROOT
  logic              root_valid;
  logic [DelayW-1:0] root;
  logic              root_aperture;

  npa_isqrt #(
      .IN_W  (RadicandW),
      .SIDE_W(1)
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (root_in_valid_q),
      .radicand_i(root_in_q),
      .side_i    (aperture_q),
      .valid_o   (root_valid),
      .root_o    (root),
      .side_o    (root_aperture)
  );

  // DELAY BANK
  // Entry 0 is the newest. Lane r of pitch M taps entry M r, so the bank is sized for M = 4.
  logic [EntryW-1:0] bank_q[BankDepth];

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      bank_q[0] <= {root_aperture, root};
      for (int entry = 1; entry < BankDepth; entry++) begin
        bank_q[entry] <= bank_q[entry-1];
      end
    end
  end

  assign shift_o = root_valid;

  // LANE TAPS
  for (genvar lane = 0; lane < NCH; lane++) begin : g_tap
    logic [EntryW-1:0] tap;

    always_comb begin
      case (pitch_shift_i)
        2'd1:    tap = bank_q[2*lane];
        2'd2:    tap = bank_q[4*lane];
        default: tap = bank_q[lane];
      endcase
    end

    assign tap_delay_o[lane]    = tap[DelayW-1:0];
    assign tap_aperture_o[lane] = tap[DelayW];
  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(dgen_pipe_nch_a, NCH >= 2 && NCH <= MaxNch)
  `NPA_ASSERT(dgen_pipe_load_step_a, !(load_i && step_i))
  `NPA_ASSERT_KNOWN(dgen_pipe_shift_known_a, shift_o)

endmodule
