// Aperture gain, which scales a beam sample by a table reciprocal of its weight sum.
`include "npa_assert.svh"

module npa_post_norm
  import npa_pkg::*;
  import npa_recip_pkg::*;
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

  localparam int unsigned Latency = 6;
  localparam int unsigned ExpW = $clog2(WsumW);
  localparam int unsigned MantW = WsumW - 1;  // mantissa below its leading one
  localparam int unsigned RecipSteps = 1 << RecipIdxW;
  localparam int unsigned StepW = 9;
  localparam int unsigned StepProdW = StepW + RecipFracW;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ProductW = BeamSampleW + RecipW;
  localparam int unsigned ScaledW = ProductW + 2;  // one rounding bit and the left shift of s = -1
  localparam int unsigned ShiftBase = BeamFracW + 1;

  localparam logic [StepProdW:0] InterpHalf = (StepProdW + 1)'(1) << (RecipFracW - 1);
  localparam logic signed [ScaledW-1:0] SatMax = ScaledW'((64'sd1 <<< (BeamSampleW - 1)) - 1);
  localparam logic signed [ScaledW-1:0] SatMin = -SatMax - ScaledW'(1);

  // CONTROL PIPELINE
  logic      valid_q[Latency];
  slot_tag_t tag_q  [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid_i;
      for (int s = 1; s < Latency; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      tag_q[0] <= in_tag_i;
    end
    for (int s = 1; s < Latency; s++) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // SAMPLE AND ZERO FLAG
  logic signed [BeamSampleW-1:0] sample_q[Latency-1];
  logic                          zero_q  [Latency-1];

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      sample_q[0] <= in_sample_i;
      zero_q[0]   <= in_wsum_i == '0;
    end
    for (int s = 1; s < Latency - 1; s++) begin
      if (valid_q[s-1]) begin
        sample_q[s] <= sample_q[s-1];
        zero_q[s]   <= zero_q[s-1];
      end
    end
  end

  // STAGE A: LEADING ONE
  logic [ ExpW-1:0] exponent;
  logic [MantW-1:0] normalized;
  logic [ ExpW-1:0] exponent_a_q;
  logic [MantW-1:0] mantissa_a_q;

  always_comb begin
    exponent = '0;
    for (int k = 1; k < WsumW; k++) begin
      if (in_wsum_i[k]) begin
        exponent = ExpW'(k);
      end
    end
  end

  assign normalized = MantW'(in_wsum_i << (ExpW'(MantW) - exponent));

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      exponent_a_q <= exponent;
      mantissa_a_q <= normalized;
    end
  end

  // STAGE B: TABLE AND INTERPOLATION PRODUCT
  // The steps T[j] - T[j+1] are constants, so no subtract precedes the multiply.
  logic [    StepW-1:0] recip_step  [RecipSteps];
  logic [RecipIdxW-1:0] table_index;
  logic [   RecipW-1:0] base_b_q;
  logic [StepProdW-1:0] interp_b_q;
  logic [   ShiftW-1:0] shift_b_q;

  for (genvar j = 0; j < RecipSteps; j++) begin : g_step
    assign recip_step[j] = StepW'(RecipTable[j] - RecipTable[j+1]);
  end

  assign table_index = mantissa_a_q[MantW-1-:RecipIdxW];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      base_b_q   <= RecipTable[{1'b0, table_index}];
      interp_b_q <= StepProdW'(recip_step[table_index]) * StepProdW'(mantissa_a_q[RecipFracW-1:0]);
      shift_b_q  <= ShiftW'(ShiftBase) + ShiftW'(exponent_a_q) - ShiftW'(norm_shift_i);
    end
  end

  // STAGE C: RECIPROCAL
  logic [RecipW-1:0] recip_c_q;
  logic [ShiftW-1:0] shift_c_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      recip_c_q <= base_b_q - RecipW'(((StepProdW + 1)'(interp_b_q) + InterpHalf) >> RecipFracW);
      shift_c_q <= shift_b_q;
    end
  end

  // STAGE D: PARTIAL PRODUCTS
  // The 22 x 17 product is split at bit 9 of the reciprocal and summed in the next stage,
  // because the whole multiply does not fit one cycle with the layout's wires.
  localparam int unsigned RecipLowW = 9;
  localparam int unsigned RecipHighW = RecipW - RecipLowW;

  logic signed [BeamSampleW+RecipLowW:0] low_d_q;
  logic signed [BeamSampleW+RecipHighW:0] high_d_q;
  logic [ShiftW-1:0] shift_d_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      low_d_q   <= sample_q[2] * $signed({1'b0, recip_c_q[RecipLowW-1:0]});
      high_d_q  <= sample_q[2] * $signed({1'b0, recip_c_q[RecipW-1:RecipLowW]});
      shift_d_q <= shift_c_q;
    end
  end

  // STAGE E: PRODUCT
  logic signed [ProductW-1:0] product_e_q;
  logic        [  ShiftW-1:0] shift_e_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      product_e_q <= (ProductW'(high_d_q) <<< RecipLowW) + ProductW'(low_d_q);
      shift_e_q   <= shift_d_q;
    end
  end

  // STAGE F: SHIFT, ROUND, SATURATE AND SELECT
  // The product is shifted right by s - 1 and keeps one bit below the result, so the
  // left shift of s = -1 and the rounding of s > 0 share one path.
  logic signed [    ScaledW-1:0] scaled;
  logic signed [    ScaledW-1:0] rounded;
  logic signed [BeamSampleW-1:0] gained;
  logic signed [BeamSampleW-1:0] out_sample_q;

  assign scaled  = (ScaledW'(product_e_q) <<< 2) >>> shift_e_q;
  assign rounded = (scaled + ScaledW'(1)) >>> 1;

  always_comb begin
    if (rounded > SatMax) begin
      gained = BeamSampleW'(SatMax);
    end else if (rounded < SatMin) begin
      gained = BeamSampleW'(SatMin);
    end else begin
      gained = BeamSampleW'(rounded);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Latency-2]) begin
      if (!tag_q[Latency-2].norm) begin
        out_sample_q <= sample_q[Latency-2];
      end else if (zero_q[Latency-2]) begin
        out_sample_q <= '0;
      end else begin
        out_sample_q <= gained;
      end
    end
  end

  assign out_valid_o  = valid_q[Latency-1];
  assign out_tag_o    = tag_q[Latency-1];
  assign out_sample_o = out_sample_q;

  // ASSERTIONS
  function automatic bit steps_fit();
    for (int j = 0; j < RecipSteps; j++) begin
      if (RecipTable[j] < RecipTable[j+1] || RecipTable[j] - RecipTable[j+1] >= (1 << StepW)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `NPA_ASSERT_INIT(norm_table_a, RecipIdxW + RecipFracW == MantW && steps_fit())
  `NPA_ASSERT_INIT(norm_shift_range_a, ShiftBase + MantW < (1 << ShiftW))
  `NPA_ASSERT(norm_latency_a, in_valid_i |-> ##Latency out_valid_o)
  `NPA_ASSERT(norm_valid_origin_a, out_valid_o |-> $past(in_valid_i, Latency))
  `NPA_ASSERT(norm_tag_a, out_valid_o |-> out_tag_o == $past(in_tag_i, Latency))
  `NPA_ASSERT(norm_bypass_a, in_valid_i && !in_tag_i.norm && !$isunknown(in_sample_i)
                             |-> ##Latency out_sample_o == $past(in_sample_i, Latency))
  `NPA_ASSERT(norm_zero_a,
              in_valid_i && in_tag_i.norm && in_wsum_i == '0 |-> ##Latency out_sample_o == '0)
  `NPA_ASSERT_KNOWN(norm_valid_known_a, out_valid_o)

  `NPA_COVER(norm_zero_c, valid_q[Latency-2] && tag_q[Latency-2].norm && zero_q[Latency-2])
  `NPA_COVER(norm_left_shift_c, valid_q[4] && tag_q[4].norm && shift_e_q == '0)
  `NPA_COVER(norm_saturate_c,
             valid_q[Latency-2] && tag_q[Latency-2].norm && (rounded > SatMax || rounded < SatMin))

endmodule
