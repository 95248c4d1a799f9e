// Channel DC removal and gain trim, shared by the beamformer and the TFM engine.
`include "npa_assert.svh"

module npa_chan_trim #(
    parameter int unsigned ADC_W = 12,

    localparam int unsigned SampleW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      strobe_i,
    input  logic        [  ADC_W-1:0] adc_i,
    input  logic        [       15:0] gain_i,
    input  logic                      dc_valid_i,      // sample in the subtract stage
    input  logic        [        3:0] dc_shift_i,      // k of the sample in the subtract stage
    input  logic                      mul_valid_i,     // sample in the multiply stage
    input  logic        [        3:0] mul_dc_shift_i,  // k of the sample in the multiply stage
    input  logic                      round_valid_i,
    output logic signed [SampleW-1:0] sample_o
);

  localparam int unsigned DcW = 32;
  localparam int unsigned DiffW = DcW + 1;
  localparam int unsigned DcOutW = SampleW + 1;
  localparam int unsigned TrimGainW = 16;
  localparam int unsigned TrimW = DcOutW + TrimGainW;
  localparam int unsigned TrimFracW = 14;
  localparam int unsigned RoundW = TrimW - TrimFracW;

  localparam logic signed [TrimW-1:0] TrimRound = TrimW'(1) <<< (TrimFracW - 1);
  localparam logic signed [RoundW-1:0] SampleMax = RoundW'(2 ** (SampleW - 1) - 1);
  localparam logic signed [RoundW-1:0] SampleMin = -RoundW'(2 ** (SampleW - 1));

  // ADC WORD AND GAIN
  // The gain trim is taken with the strobe, like the DC shift, so a commit between a strobe and
  // its multiply cannot give one sample a new gain and an old DC shift.
  logic signed [SampleW-1:0] x16_q;
  logic        [       15:0] gain_q;

  always_ff @(posedge clk_i) begin
    if (strobe_i) begin
      x16_q  <= $signed(SampleW'(adc_i) << (SampleW - ADC_W));
      gain_q <= gain_i;
    end
  end

  // DC SUBTRACT
  logic signed [   DcW-1:0] dc_q;
  logic signed [ DiffW-1:0] diff_q;
  logic signed [DcOutW-1:0] dc_out_q;

  always_ff @(posedge clk_i) begin
    if (dc_valid_i) begin
      diff_q <= DiffW'($signed({x16_q, 16'h0000})) - DiffW'(dc_q);
      if (dc_shift_i == '0) begin
        dc_out_q <= DcOutW'(x16_q);
      end else begin
        dc_out_q <= DcOutW'(x16_q) - DcOutW'($signed(dc_q[DcW-1-:SampleW]));
      end
    end
  end

  // DC ESTIMATE UPDATE
  // The estimate is written two cycles after the strobe, in time for the next strobe's subtract.
  logic signed [DcW-1:0] dc_step;

  assign dc_step = DcW'(diff_q >>> mul_dc_shift_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else if (mul_valid_i && mul_dc_shift_i != '0) begin
      dc_q <= dc_q + dc_step;
    end
  end

  // GAIN TRIM
  logic signed [  TrimW-1:0] trim_q;
  logic signed [  TrimW-1:0] trim_rounded;
  logic signed [ RoundW-1:0] trim_shifted;
  logic signed [SampleW-1:0] sample_q;

  always_ff @(posedge clk_i) begin
    if (mul_valid_i) begin
      trim_q <= TrimW'(dc_out_q) * TrimW'($signed({1'b0, gain_q}));
    end
  end

  assign trim_rounded = trim_q + TrimRound;
  assign trim_shifted = RoundW'(trim_rounded >>> TrimFracW);

  always_ff @(posedge clk_i) begin
    if (round_valid_i) begin
      if (trim_shifted > SampleMax) begin
        sample_q <= SampleMax[SampleW-1:0];
      end else if (trim_shifted < SampleMin) begin
        sample_q <= SampleMin[SampleW-1:0];
      end else begin
        sample_q <= trim_shifted[SampleW-1:0];
      end
    end
  end

  assign sample_o = sample_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(trim_adc_w_a, ADC_W >= 2 && ADC_W <= SampleW)
  `NPA_ASSERT(dc_stage_order_a, mul_valid_i |-> $past(dc_valid_i))
  `NPA_ASSERT(round_stage_order_a, round_valid_i |-> $past(mul_valid_i))

endmodule
