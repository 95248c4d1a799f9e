// Time-corrected gain, roll removal and the 16-bit output sample.
`include "npa_assert.svh"

module npa_post_tcg
  import npa_pkg::*;
#(
    parameter int unsigned CLK_PER_SAMPLE = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  tcg_point_t  [  TcgPoints-1:0] tcg_i,
    input  logic        [           14:0] rec_len_i,
    input  logic                          env_mode_i,
    input  logic                          valid_i,
    input  slot_tag_t                     tag_i,
    input  logic        [       EnvW-1:0] magnitude_i,
    input  logic signed [BeamSampleW-1:0] inphase_i,
    output logic                          valid_o,
    output slot_tag_t                     tag_o,
    output logic signed [      NIdxW-1:0] index_o,      // record sample n
    output logic                          item_o,       // 0 <= n < L
    output logic                          final_o,      // n == L-1
    output logic        [       EnvW-1:0] gained_o,
    output logic        [       EnvW-1:0] ungained_o,
    output logic        [    SampleW-1:0] sample_o,
    output logic        [      SampleW:0] key_o         // compared by the decimator
);

  localparam int unsigned ChainLag = roll(CLK_PER_SAMPLE) - 1;  // chain input of record sample 0
  localparam int unsigned GainAccW = 32;
  localparam int unsigned GainSplit = GainW / 2;
  localparam int unsigned GainFrac = 12;
  localparam int unsigned EnvProdW = EnvW + GainW;
  localparam int unsigned RfProdW = BeamSampleW + GainW + 1;
  localparam int unsigned EnvShiftW = EnvProdW - GainFrac + 1;
  localparam int unsigned RfShiftW = RfProdW - GainFrac;
  localparam int unsigned PreW = EnvW + 2;
  localparam int unsigned OutShiftW = PreW - BeamFracW;
  localparam logic [EnvShiftW-1:0] EnvMax = EnvShiftW'((64'd1 << EnvW) - 1);
  localparam logic signed [RfShiftW-1:0] RfMax = RfShiftW'((64'sd1 <<< (BeamSampleW - 1)) - 1);
  localparam logic signed [RfShiftW-1:0] RfMin = -RfMax - RfShiftW'(1);
  localparam logic signed [OutShiftW-1:0] OutMax = OutShiftW'((64'sd1 <<< (SampleW - 1)) - 1);
  localparam logic signed [OutShiftW-1:0] OutMin = -OutMax - OutShiftW'(1);
  localparam logic signed [OutShiftW-1:0] EnvOutMax = OutShiftW'((64'sd1 <<< SampleW) - 1);

  // STAGE A: RECORD INDEX
  logic                          slot_data;
  logic signed [      NIdxW-1:0] index;
  logic                          valid_a_q;
  slot_tag_t                     tag_a_q;
  logic signed [      NIdxW-1:0] index_a_q;
  logic                          item_a_q;
  logic                          final_a_q;
  logic        [       EnvW-1:0] magnitude_a_q;
  logic signed [BeamSampleW-1:0] inphase_a_q;

  assign slot_data = valid_i && tag_i.kind == SlotData;
  assign index     = tag_i.n - NIdxW'(ChainLag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
      item_a_q  <= 1'b0;
      final_a_q <= 1'b0;
    end else begin
      valid_a_q <= valid_i;
      item_a_q  <= slot_data && index >= 0 && index < $signed({1'b0, rec_len_i});
      final_a_q <= slot_data && index == $signed({1'b0, rec_len_i}) - NIdxW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tag_a_q       <= tag_i;
      index_a_q     <= index;
      magnitude_a_q <= magnitude_i;
      inphase_a_q   <= inphase_i;
    end
  end

  // STAGE B: GAIN ACCUMULATOR
  // The gain steps once per record sample, on the first slot of that sample, and holds
  // for the other beams.
  logic        [         GainAccW-1:0] gain_q;
  logic        [  $clog2(TcgPoints):0] next_point_q;
  logic        [$clog2(TcgPoints)-1:0] slope_point_q;
  logic                                loaded_q;
  logic signed [            NIdxW-1:0] gain_index_q;
  logic        [                 15:0] next_pos;
  logic        [                 15:0] next_gain;
  logic                                point_due;
  logic signed [         GainAccW+1:0] gain_sum;
  logic        [         GainAccW-1:0] gain_stepped;
  logic                                record_start;
  logic                                new_sample;

  assign next_pos = tcg_i[next_point_q[$clog2(TcgPoints)-1:0]].pos;
  assign next_gain = tcg_i[next_point_q[$clog2(TcgPoints)-1:0]].gain;
  assign point_due = !next_point_q[$clog2(TcgPoints)] && next_pos == index_a_q;
  assign gain_sum = $signed({2'b00, gain_q}) + (GainAccW + 2)'(tcg_i[slope_point_q].slope);
  assign record_start = valid_a_q && tag_a_q.kind == SlotData && tag_a_q.first;
  assign new_sample = item_a_q && index_a_q != gain_index_q;

  always_comb begin
    if (!loaded_q) begin
      gain_stepped = gain_q;
    end else if (gain_sum[GainAccW+1]) begin
      gain_stepped = '0;
    end else if (gain_sum[GainAccW]) begin
      gain_stepped = '1;
    end else begin
      gain_stepped = gain_sum[GainAccW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q        <= '0;
      next_point_q  <= '0;
      slope_point_q <= '0;
      loaded_q      <= 1'b0;
      gain_index_q  <= '0;
    end else if (record_start) begin
      gain_q       <= {tcg_i[0].gain, 16'h0000};
      next_point_q <= '0;
      loaded_q     <= 1'b0;
      gain_index_q <= -NIdxW'(1);
    end else if (new_sample) begin
      gain_index_q <= index_a_q;
      if (point_due) begin
        gain_q        <= {next_gain, 16'h0000};
        slope_point_q <= next_point_q[$clog2(TcgPoints)-1:0];
        next_point_q  <= next_point_q + 1'b1;
        loaded_q      <= 1'b1;
      end else begin
        gain_q <= gain_stepped;
      end
    end
  end

  logic                          valid_b_q;
  slot_tag_t                     tag_b_q;
  logic signed [      NIdxW-1:0] index_b_q;
  logic                          item_b_q;
  logic                          final_b_q;
  logic        [       EnvW-1:0] magnitude_b_q;
  logic signed [BeamSampleW-1:0] inphase_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
      item_b_q  <= 1'b0;
      final_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
      item_b_q  <= item_a_q;
      final_b_q <= final_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_a_q) begin
      tag_b_q       <= tag_a_q;
      index_b_q     <= index_a_q;
      magnitude_b_q <= magnitude_a_q;
      inphase_b_q   <= inphase_a_q;
    end
  end

  // SIDE PIPELINE
  // Stages C to G carry the slot, its flags and the ungained envelope.
  localparam int unsigned SideStages = 5;

  logic                    valid_side_q   [SideStages];
  logic                    item_side_q    [SideStages];
  logic                    final_side_q   [SideStages];
  slot_tag_t               tag_side_q     [SideStages];
  logic signed [NIdxW-1:0] index_side_q   [SideStages];
  logic        [ EnvW-1:0] ungained_side_q[SideStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SideStages; s++) begin
        valid_side_q[s] <= 1'b0;
        item_side_q[s]  <= 1'b0;
        final_side_q[s] <= 1'b0;
      end
    end else begin
      valid_side_q[0] <= valid_b_q;
      item_side_q[0]  <= item_b_q;
      final_side_q[0] <= final_b_q;
      for (int s = 1; s < SideStages; s++) begin
        valid_side_q[s] <= valid_side_q[s-1];
        item_side_q[s]  <= item_side_q[s-1];
        final_side_q[s] <= final_side_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_b_q) begin
      tag_side_q[0]      <= tag_b_q;
      index_side_q[0]    <= index_b_q;
      ungained_side_q[0] <= magnitude_b_q;
    end
    for (int s = 1; s < SideStages; s++) begin
      if (valid_side_q[s-1]) begin
        tag_side_q[s]      <= tag_side_q[s-1];
        index_side_q[s]    <= index_side_q[s-1];
        ungained_side_q[s] <= ungained_side_q[s-1];
      end
    end
  end

  // STAGE C: PARTIAL PRODUCTS
  // The 20-bit gain is split in halves so that each multiply stays within one stage.
  logic        [          GainSplit-1:0] gain_high;
  logic        [          GainSplit-1:0] gain_low;
  logic        [     EnvW+GainSplit-1:0] env_high_q;
  logic        [     EnvW+GainSplit-1:0] env_low_q;
  logic signed [BeamSampleW+GainSplit:0] rf_high_q;
  logic signed [BeamSampleW+GainSplit:0] rf_low_q;

  assign gain_high = gain_q[GainAccW-1-:GainSplit];
  assign gain_low  = gain_q[GainAccW-1-GainSplit-:GainSplit];

  always_ff @(posedge clk_i) begin
    if (valid_b_q) begin
      env_high_q <= (EnvW + GainSplit)'(magnitude_b_q) * (EnvW + GainSplit)'(gain_high);
      env_low_q <= (EnvW + GainSplit)'(magnitude_b_q) * (EnvW + GainSplit)'(gain_low);
      rf_high_q  <= (BeamSampleW + GainSplit + 1)'(inphase_b_q)
          * (BeamSampleW + GainSplit + 1)'($signed(
          {1'b0, gain_high}
      ));
      rf_low_q   <= (BeamSampleW + GainSplit + 1)'(inphase_b_q)
          * (BeamSampleW + GainSplit + 1)'($signed(
          {1'b0, gain_low}
      ));
    end
  end

  // STAGE D: FULL PRODUCTS
  logic        [EnvProdW-1:0] env_prod_q;
  logic signed [ RfProdW-1:0] rf_prod_q;

  always_ff @(posedge clk_i) begin
    if (valid_side_q[0]) begin
      env_prod_q <= (EnvProdW'(env_high_q) << GainSplit) + EnvProdW'(env_low_q);
      rf_prod_q  <= (RfProdW'(rf_high_q) <<< GainSplit) + RfProdW'(rf_low_q);
    end
  end

  // STAGE E: ROUNDING
  logic        [EnvShiftW-1:0] env_shift_q;
  logic signed [ RfShiftW-1:0] rf_shift_q;

  always_ff @(posedge clk_i) begin
    if (valid_side_q[1]) begin
      env_shift_q <= EnvShiftW'(((EnvProdW + 1)'(env_prod_q) + (EnvProdW + 1)'(1 << (GainFrac - 1)))
                                >> GainFrac);
      rf_shift_q <= RfShiftW'((rf_prod_q + RfProdW'(1 << (GainFrac - 1))) >>> GainFrac);
    end
  end

  // STAGE F: GAINED ENVELOPE AND RF
  logic        [       EnvW-1:0] gained;
  logic signed [BeamSampleW-1:0] rf;
  logic        [       EnvW-1:0] gained_f_q;
  logic signed [       PreW-1:0] pre_q;

  always_comb begin
    gained = (env_shift_q > EnvMax) ? EnvMax[EnvW-1:0] : env_shift_q[EnvW-1:0];
    if (rf_shift_q > RfMax) begin
      rf = RfMax[BeamSampleW-1:0];
    end else if (rf_shift_q < RfMin) begin
      rf = RfMin[BeamSampleW-1:0];
    end else begin
      rf = rf_shift_q[BeamSampleW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_side_q[2]) begin
      gained_f_q <= gained;
      if (env_mode_i) begin
        pre_q <= $signed({2'b00, gained}) + PreW'(1 << (BeamFracW - 1));
      end else begin
        pre_q <= PreW'(rf) + PreW'(1 << (BeamFracW - 1));
      end
    end
  end

  // STAGE G: OUTPUT SAMPLE
  logic signed [OutShiftW-1:0] out_shift;
  logic        [  SampleW-1:0] sample;
  logic        [    SampleW:0] key;
  logic        [  SampleW-1:0] sample_q;
  logic        [    SampleW:0] key_q;
  logic        [     EnvW-1:0] gained_q;

  assign out_shift = OutShiftW'(pre_q >>> BeamFracW);

  always_comb begin
    if (env_mode_i) begin
      sample = (out_shift > EnvOutMax) ? '1 : out_shift[SampleW-1:0];
      key    = {1'b0, sample};
    end else begin
      if (out_shift > OutMax) begin
        sample = OutMax[SampleW-1:0];
      end else if (out_shift < OutMin) begin
        sample = OutMin[SampleW-1:0];
      end else begin
        sample = out_shift[SampleW-1:0];
      end
      key = sample[SampleW-1] ? (SampleW + 1)'(0) - {1'b1, sample} : {1'b0, sample};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_side_q[3]) begin
      sample_q <= sample;
      key_q    <= key;
      gained_q <= gained_f_q;
    end
  end

  assign valid_o    = valid_side_q[SideStages-1];
  assign tag_o      = tag_side_q[SideStages-1];
  assign index_o    = index_side_q[SideStages-1];
  assign item_o     = item_side_q[SideStages-1];
  assign final_o    = final_side_q[SideStages-1];
  assign gained_o   = gained_q;
  assign ungained_o = ungained_side_q[SideStages-1];
  assign sample_o   = sample_q;
  assign key_o      = key_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(tcg_gain_split_a, GainW == 2 * GainSplit && GainAccW - GainFrac == GainW)
  `NPA_ASSERT(tcg_final_item_a, final_o |-> item_o)
  `NPA_ASSERT(tcg_item_order_a, new_sample && !point_due |-> loaded_q || gain_q == gain_stepped)
  `NPA_ASSERT_KNOWN(tcg_valid_known_a, valid_o)
  `NPA_COVER(tcg_saturate_high_c,
             new_sample && loaded_q && gain_sum[GainAccW] && !gain_sum[GainAccW+1])
  `NPA_COVER(tcg_saturate_low_c, new_sample && loaded_q && gain_sum[GainAccW+1])

endmodule
