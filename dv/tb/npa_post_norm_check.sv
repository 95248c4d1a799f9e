// Reference of the aperture gain, bound into every npa_post_norm of a simulation.
`include "npa_assert.svh"

module npa_post_norm_check
  import npa_pkg::*;
  import npa_recip_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [            2:0] norm_shift_i,
    input logic                          in_valid_i,
    input slot_tag_t                     in_tag_i,
    input logic signed [BeamSampleW-1:0] in_sample_i,
    input logic        [      WsumW-1:0] in_wsum_i,
    input logic signed [BeamSampleW-1:0] out_sample_o
);

  localparam int unsigned MantW = WsumW - 1;
  localparam longint SatMax = (64'sd1 <<< (BeamSampleW - 1)) - 1;
  localparam longint SatMin = -SatMax - 1;

  // REFERENCE
  // W is normalized to its leading one, the table reciprocal is interpolated with
  // rounding, and the product is shifted by BeamFracW + e - NORM_SHIFT with rounding
  // and saturated.
  function automatic logic signed [BeamSampleW-1:0] gain_reference(
      input logic signed [BeamSampleW-1:0] sample, input logic [WsumW-1:0] wsum,
      input logic [2:0] shift_n);
    longint leading;
    longint offset;
    logic [RecipIdxW:0] row;
    logic [RecipIdxW:0] next_row;
    longint fraction;
    longint recip;
    longint product;
    longint shift;
    longint value;
    if (wsum == '0) begin
      return '0;
    end
    leading = 0;
    for (int k = 0; k < WsumW; k++) begin
      if (wsum[k]) begin
        leading = longint'(k);
      end
    end
    offset = (longint'(wsum) << (longint'(MantW) - leading)) - (64'sd1 <<< MantW);
    row = (RecipIdxW + 1)'(offset >>> RecipFracW);
    next_row = row + 1'b1;
    fraction = offset % (64'sd1 <<< RecipFracW);
    recip = longint'(RecipTable[row])
        - ((longint'(RecipTable[row]) - longint'(RecipTable[next_row])) * fraction
           + (64'sd1 <<< (RecipFracW - 1))) / (64'sd1 <<< RecipFracW);
    product = longint'(sample) * recip;
    shift = longint'(BeamFracW) + leading - longint'(shift_n);
    if (shift <= 0) begin
      value = product <<< -shift;
    end else begin
      value = (product + (64'sd1 <<< (shift - 1))) >>> shift;
    end
    if (value > SatMax) begin
      value = SatMax;
    end else if (value < SatMin) begin
      value = SatMin;
    end
    return BeamSampleW'(value);
  endfunction

  logic signed [BeamSampleW-1:0] expected;

  assign expected = gain_reference(in_sample_i, in_wsum_i, norm_shift_i);

  // EXACTNESS
  `NPA_ASSERT(norm_exact_a, in_valid_i && in_tag_i.norm && !$isunknown({in_sample_i, in_wsum_i})
                            |-> ##LATENCY out_sample_o == $past(expected, LATENCY))

endmodule

bind npa_post_norm npa_post_norm_check u_norm_check (.*);
