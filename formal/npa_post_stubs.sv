// One-stage stand-ins for the filters, the aperture-gain stage and the square root.

// Each keeps the ports of its unit and delays valid and tag by one cycle. The data outputs
// are left undriven, so the proof makes them free.

module npa_post_norm
  import npa_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [            2:0] norm_shift_i,
    input  logic                          in_valid_i,
    input  slot_tag_t                     in_tag_i,
    input  logic signed [BeamSampleW-1:0] in_sample_i,
    input  logic        [      WsumW-1:0] in_wsum_i,
    output logic                          out_valid_o,
    output slot_tag_t                     out_tag_o,
    output logic signed [BeamSampleW-1:0] out_sample_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) out_tag_o <= in_tag_i;

  logic unused_inputs;
  assign unused_inputs = ^{norm_shift_i, in_sample_i, in_wsum_i};

endmodule

module npa_post_fir
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM  = 4,
    parameter int unsigned SIDE_W = 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic        [    FirHalf-1:0][CoefW-1:0] coef_a_i,
    input  logic        [    FirHalf-1:0][CoefW-1:0] coef_b_i,
    input  logic                                     valid_i,
    input  logic                                     shift_i,
    input  logic signed [BeamSampleW-1:0]            sample_i,
    input  logic        [     SIDE_W-1:0]            side_i,
    output logic                                     valid_o,
    output logic signed [BeamSampleW-1:0]            sample_o,
    output logic        [     SIDE_W-1:0]            side_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) side_o <= side_i;

  logic unused_inputs;
  assign unused_inputs = ^{coef_a_i, coef_b_i, shift_i, sample_i, NBEAM};

endmodule

module npa_post_hilbert
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned SIDE_W         = 1
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic        [hil_coefs(CLK_PER_SAMPLE)-1:0][CoefW-1:0] coef_i,
    input  logic                                                   valid_i,
    input  logic                                                   shift_i,
    input  logic signed [              BeamSampleW-1:0]            sample_i,
    input  logic        [                   SIDE_W-1:0]            side_i,
    output logic                                                   valid_o,
    output logic signed [              BeamSampleW-1:0]            inphase_o,
    output logic signed [              BeamSampleW-1:0]            quadrature_o,
    output logic        [                   SIDE_W-1:0]            side_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) side_o <= side_i;

  logic unused_inputs;
  assign unused_inputs = ^{coef_i, shift_i, sample_i, NBEAM};

endmodule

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) side_o <= side_i;

  logic unused_inputs;
  assign unused_inputs = ^radicand_i;

endmodule
