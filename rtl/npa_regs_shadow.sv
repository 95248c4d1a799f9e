// Shadow and active copies of the settings that shape a record, with their commit.
`include "npa_assert.svh"

module npa_regs_shadow
  import npa_pkg::*;
  import npa_regs_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,

    localparam int unsigned NumHil = hil_coefs(CLK_PER_SAMPLE)
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  logic                   write_i,       // one register write this cycle
    input  reg_sel_e               sel_i,
    input  logic     [RegIdxW-1:0] idx_i,
    input  logic     [  AxiDw-1:0] wdata_i,
    input  logic     [  AxiDw-1:0] byte_mask_i,
    output logic     [  AxiDw-1:0] rdata_o,       // shadow value of the addressed setting
    output logic                   start_clamp_o,

    // COMMIT
    input logic commit_i,

    // ACTIVE SETTINGS
    output settings_t                             settings_o,
    output logic       [  FirHalf-1:0][CoefW-1:0] fir_a_o,
    output logic       [  FirHalf-1:0][CoefW-1:0] fir_b_o,
    output logic       [   NumHil-1:0][CoefW-1:0] hilbert_o,
    output tcg_point_t [TcgPoints-1:0]            tcg_o,
    output logic       [      NCH-1:0][     15:0] gain_trim_o
);

  localparam int unsigned HilIdxW = $clog2(NumHil);

  localparam logic [15:0] StartMinValue = 16'(roll(CLK_PER_SAMPLE));
  localparam logic [14:0] RecLenMinValue = 15'(RecLenMin);
  localparam logic [14:0] RecLenMaxValue = 15'(RecLenMax);

  localparam settings_t SettingsReset = '{
      start_delay: StartMinValue,
      rec_len: RecLenMinValue,
      decim: 5'd1,
      env_mode: 1'b0,
      dc_shift: 4'd0,
      norm_shift: 3'($clog2(NCH)),
      pulse_width: 8'd8,
      fit_span_log2: 2'd2
  };

  localparam logic [npa_hilbert_pkg::HilCoefsMax-1:0][npa_hilbert_pkg::HilCoefW-1:0] HilTable =
      npa_hilbert_pkg::hil_default(
      NumHil
  );
  localparam logic [NumHil-1:0][CoefW-1:0] HilReset = HilTable[NumHil-1:0];

  // SHADOW AND ACTIVE COPIES
  settings_t                                                settings_shadow_q;
  settings_t                                                settings_active_q;
  logic       [                     FirHalf-1:0][CoefW-1:0] fir_a_shadow_q;
  logic       [                     FirHalf-1:0][CoefW-1:0] fir_a_active_q;
  logic       [                     FirHalf-1:0][CoefW-1:0] fir_b_shadow_q;
  logic       [                     FirHalf-1:0][CoefW-1:0] fir_b_active_q;
  logic       [                      NumHil-1:0][CoefW-1:0] hilbert_shadow_q;
  logic       [                      NumHil-1:0][CoefW-1:0] hilbert_active_q;
  tcg_point_t [                   TcgPoints-1:0]            tcg_shadow_q;
  tcg_point_t [                   TcgPoints-1:0]            tcg_active_q;
  logic       [                         NCH-1:0][     15:0] gain_shadow_q;
  logic       [                         NCH-1:0][     15:0] gain_active_q;
  logic       [                       AxiDw-1:0]            setting_word;
  logic       [                       AxiDw-1:0]            setting_merged;
  logic                                                     start_clamp;

  // Reads are padded to a power of two so that an index past the array reads zero.
  logic       [                      MaxNch-1:0][     15:0] gain_padded;
  logic       [npa_hilbert_pkg::HilCoefsMax-1:0][CoefW-1:0] hilbert_padded;

  assign gain_padded = (MaxNch * 16)'(gain_shadow_q);
  assign hilbert_padded = (npa_hilbert_pkg::HilCoefsMax * CoefW)'(hilbert_shadow_q);

  // READ BACK
  always_comb begin
    case (sel_i)
      SelStartDelay: setting_word = AxiDw'(settings_shadow_q.start_delay);
      SelRecLen:     setting_word = AxiDw'(settings_shadow_q.rec_len);
      SelDecim:      setting_word = AxiDw'(settings_shadow_q.decim);
      SelMode:       setting_word = AxiDw'(settings_shadow_q.env_mode);
      SelDcShift:    setting_word = AxiDw'(settings_shadow_q.dc_shift);
      SelNormShift:  setting_word = AxiDw'(settings_shadow_q.norm_shift);
      SelPulseWidth: setting_word = AxiDw'(settings_shadow_q.pulse_width);
      SelFitSpan:    setting_word = AxiDw'(settings_shadow_q.fit_span_log2);
      SelFirA:       setting_word = AxiDw'(fir_a_shadow_q[idx_i[4:0]]);
      SelFirB:       setting_word = AxiDw'(fir_b_shadow_q[idx_i[4:0]]);
      SelHilbert:    setting_word = AxiDw'(hilbert_padded[idx_i[4:0]]);
      SelTcgPos:     setting_word = {tcg_shadow_q[idx_i[3:0]].gain, tcg_shadow_q[idx_i[3:0]].pos};
      SelTcgSlope:   setting_word = tcg_shadow_q[idx_i[3:0]].slope;
      SelGainTrim:   setting_word = AxiDw'(gain_padded[idx_i]);
      default:       setting_word = '0;
    endcase
  end

  assign setting_merged = (setting_word & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign start_clamp = write_i && sel_i == SelStartDelay && setting_merged[15:0] < StartMinValue;

  // SHADOW WRITE AND COMMIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_shadow_q <= SettingsReset;
      settings_active_q <= SettingsReset;
      fir_a_shadow_q    <= '0;
      fir_a_active_q    <= '0;
      fir_b_shadow_q    <= '0;
      fir_b_active_q    <= '0;
      fir_a_shadow_q[FirHalf-1] <= 16'd16384;
      fir_a_active_q[FirHalf-1] <= 16'd16384;
      fir_b_shadow_q[FirHalf-1] <= 16'd16384;
      fir_b_active_q[FirHalf-1] <= 16'd16384;
      hilbert_shadow_q  <= HilReset;
      hilbert_active_q  <= HilReset;
      for (int p = 0; p < TcgPoints; p++) begin
        tcg_shadow_q[p] <= '{pos: (p == 0) ? 16'h0000 : 16'hFFFF, gain: 16'd256, slope: '0};
        tcg_active_q[p] <= '{pos: (p == 0) ? 16'h0000 : 16'hFFFF, gain: 16'd256, slope: '0};
      end
      for (int ch = 0; ch < NCH; ch++) begin
        gain_shadow_q[ch] <= 16'h4000;
        gain_active_q[ch] <= 16'h4000;
      end
    end else begin
      if (write_i) begin
        case (sel_i)
          SelStartDelay: begin
            settings_shadow_q.start_delay <= start_clamp ? StartMinValue : setting_merged[15:0];
          end
          SelRecLen: begin
            if (setting_merged[14:0] < RecLenMinValue) begin
              settings_shadow_q.rec_len <= RecLenMinValue;
            end else if (setting_merged[14:0] > RecLenMaxValue) begin
              settings_shadow_q.rec_len <= RecLenMaxValue;
            end else begin
              settings_shadow_q.rec_len <= setting_merged[14:0];
            end
          end
          SelDecim: begin
            if (setting_merged[4:0] == 5'd0) begin
              settings_shadow_q.decim <= 5'd1;
            end else if (setting_merged[4:0] > 5'd16) begin
              settings_shadow_q.decim <= 5'd16;
            end else begin
              settings_shadow_q.decim <= setting_merged[4:0];
            end
          end
          SelMode:      settings_shadow_q.env_mode <= setting_merged[0];
          SelDcShift:   settings_shadow_q.dc_shift <= setting_merged[3:0];
          SelNormShift: settings_shadow_q.norm_shift <= setting_merged[2:0];
          SelPulseWidth: begin
            settings_shadow_q.pulse_width <= setting_merged[7:0] == 8'd0 ? 8'd1 :
                setting_merged[7:0];
          end
          SelFitSpan:   settings_shadow_q.fit_span_log2 <= setting_merged[1:0];
          SelFirA:      fir_a_shadow_q[idx_i[4:0]] <= setting_merged[15:0];
          SelFirB:      fir_b_shadow_q[idx_i[4:0]] <= setting_merged[15:0];
          SelHilbert:   hilbert_shadow_q[idx_i[HilIdxW-1:0]] <= setting_merged[15:0];
          SelTcgPos: begin
            tcg_shadow_q[idx_i[3:0]].pos  <= setting_merged[15:0];
            tcg_shadow_q[idx_i[3:0]].gain <= setting_merged[31:16];
          end
          SelTcgSlope:  tcg_shadow_q[idx_i[3:0]].slope <= setting_merged;
          SelGainTrim:  gain_shadow_q[idx_i] <= setting_merged[15:0];
          default:      ;
        endcase
      end

      if (commit_i) begin
        settings_active_q <= settings_shadow_q;
        fir_a_active_q    <= fir_a_shadow_q;
        fir_b_active_q    <= fir_b_shadow_q;
        hilbert_active_q  <= hilbert_shadow_q;
        tcg_active_q      <= tcg_shadow_q;
        gain_active_q     <= gain_shadow_q;
      end
    end
  end

  assign rdata_o       = setting_word;
  assign start_clamp_o = start_clamp;
  assign settings_o    = settings_active_q;
  assign fir_a_o       = fir_a_active_q;
  assign fir_b_o       = fir_b_active_q;
  assign hilbert_o     = hilbert_active_q;
  assign tcg_o         = tcg_active_q;
  assign gain_trim_o   = gain_active_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(hilbert_count_a, NumHil == 8 || NumHil == 16 || NumHil == 32)
  `NPA_ASSERT(start_delay_range_a, settings_shadow_q.start_delay >= StartMinValue)
  `NPA_ASSERT(
      rec_len_range_a,
      settings_shadow_q.rec_len >= RecLenMinValue && settings_shadow_q.rec_len <= RecLenMaxValue)
  `NPA_ASSERT(decim_range_a, settings_shadow_q.decim >= 5'd1 && settings_shadow_q.decim <= 5'd16)
  `NPA_ASSERT(hilbert_index_a, write_i && sel_i == SelHilbert |-> 32'(idx_i) < NumHil)
  `NPA_ASSERT(gain_index_a, write_i && sel_i == SelGainTrim |-> 32'(idx_i) < NCH)
  `NPA_COVER(commit_c, commit_i)

endmodule
