// Miter of npa_regs_shadow against its mutant m01, each copy driving its own TCG stage.
module npa_regs_shadow_m01_miter
  import npa_pkg::*;
  import npa_regs_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,

    localparam int unsigned NumHil = hil_coefs(CLK_PER_SAMPLE)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          write_i,
    input reg_sel_e                      sel_i,
    input logic        [    RegIdxW-1:0] idx_i,
    input logic        [      AxiDw-1:0] wdata_i,
    input logic        [      AxiDw-1:0] byte_mask_i,
    input logic                          commit_i,
    input logic                          valid_i,
    input slot_tag_t                     tag_i,
    input logic        [       EnvW-1:0] magnitude_i,
    input logic signed [BeamSampleW-1:0] inphase_i
);

  // OUTPUTS OF BOTH COPIES
  logic        [    AxiDw-1:0]            original_rdata;
  logic        [    AxiDw-1:0]            mutant_rdata;
  logic                                   original_start_clamp;
  logic                                   mutant_start_clamp;
  settings_t                              original_settings;
  settings_t                              mutant_settings;
  logic        [  FirHalf-1:0][CoefW-1:0] original_fir_a;
  logic        [  FirHalf-1:0][CoefW-1:0] mutant_fir_a;
  logic        [  FirHalf-1:0][CoefW-1:0] original_fir_b;
  logic        [  FirHalf-1:0][CoefW-1:0] mutant_fir_b;
  logic        [   NumHil-1:0][CoefW-1:0] original_hilbert;
  logic        [   NumHil-1:0][CoefW-1:0] mutant_hilbert;
  tcg_point_t  [TcgPoints-1:0]            original_tcg;
  tcg_point_t  [TcgPoints-1:0]            mutant_tcg;
  logic        [      NCH-1:0][     15:0] original_gain_trim;
  logic        [      NCH-1:0][     15:0] mutant_gain_trim;

  // TCG STAGE OUTPUTS
  logic                                   original_valid;
  logic                                   mutant_valid;
  slot_tag_t                              original_tag;
  slot_tag_t                              mutant_tag;
  logic signed [    NIdxW-1:0]            original_index;
  logic signed [    NIdxW-1:0]            mutant_index;
  logic                                   original_item;
  logic                                   mutant_item;
  logic                                   original_final;
  logic                                   mutant_final;
  logic        [     EnvW-1:0]            original_gained;
  logic        [     EnvW-1:0]            mutant_gained;
  logic        [     EnvW-1:0]            original_ungained;
  logic        [     EnvW-1:0]            mutant_ungained;
  logic        [  SampleW-1:0]            original_sample;
  logic        [  SampleW-1:0]            mutant_sample;
  logic        [    SampleW:0]            original_key;
  logic        [    SampleW:0]            mutant_key;

  npa_regs_shadow #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_original (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (write_i),
      .sel_i        (sel_i),
      .idx_i        (idx_i),
      .wdata_i      (wdata_i),
      .byte_mask_i  (byte_mask_i),
      .rdata_o      (original_rdata),
      .start_clamp_o(original_start_clamp),
      .commit_i     (commit_i),
      .settings_o   (original_settings),
      .fir_a_o      (original_fir_a),
      .fir_b_o      (original_fir_b),
      .hilbert_o    (original_hilbert),
      .tcg_o        (original_tcg),
      .gain_trim_o  (original_gain_trim)
  );

  npa_regs_shadow_m01 #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (write_i),
      .sel_i        (sel_i),
      .idx_i        (idx_i),
      .wdata_i      (wdata_i),
      .byte_mask_i  (byte_mask_i),
      .rdata_o      (mutant_rdata),
      .start_clamp_o(mutant_start_clamp),
      .commit_i     (commit_i),
      .settings_o   (mutant_settings),
      .fir_a_o      (mutant_fir_a),
      .fir_b_o      (mutant_fir_b),
      .hilbert_o    (mutant_hilbert),
      .tcg_o        (mutant_tcg),
      .gain_trim_o  (mutant_gain_trim)
  );

  // TCG STAGES
  // The active TCG table has one reader, the TCG stage of npa_post, so the mutant's table is
  // compared where that stage uses it.
  npa_post_tcg #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_original_tcg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tcg_i      (original_tcg),
      .rec_len_i  (original_settings.rec_len),
      .env_mode_i (original_settings.env_mode),
      .valid_i    (valid_i),
      .tag_i      (tag_i),
      .magnitude_i(magnitude_i),
      .inphase_i  (inphase_i),
      .valid_o    (original_valid),
      .tag_o      (original_tag),
      .index_o    (original_index),
      .item_o     (original_item),
      .final_o    (original_final),
      .gained_o   (original_gained),
      .ungained_o (original_ungained),
      .sample_o   (original_sample),
      .key_o      (original_key)
  );

  npa_post_tcg #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_mutant_tcg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tcg_i      (mutant_tcg),
      .rec_len_i  (mutant_settings.rec_len),
      .env_mode_i (mutant_settings.env_mode),
      .valid_i    (valid_i),
      .tag_i      (tag_i),
      .magnitude_i(magnitude_i),
      .inphase_i  (inphase_i),
      .valid_o    (mutant_valid),
      .tag_o      (mutant_tag),
      .index_o    (mutant_index),
      .item_o     (mutant_item),
      .final_o    (mutant_final),
      .gained_o   (mutant_gained),
      .ungained_o (mutant_ungained),
      .sample_o   (mutant_sample),
      .key_o      (mutant_key)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // RECORD FRAMING
  // Every record opens with its first slot, and a settings commit waits until the last
  // record has left the post-processing chain, so after a reset or a commit the next sample
  // slot is a first slot.
  logic data_slot;
  logic need_start_q = 1'b1;

  assign data_slot = valid_i && tag_i.kind == SlotData;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      need_start_q <= 1'b1;
    end else if (data_slot && tag_i.first) begin
      need_start_q <= 1'b0;
    end else if (commit_i) begin
      need_start_q <= 1'b1;
    end
  end

  always_comb begin
    if ((need_start_q || commit_i) && data_slot) begin
      assume (tag_i.first);
    end
  end

  // EQUAL OUTPUTS
  logic [15:0] same;

  assign same[0]  = original_rdata == mutant_rdata;
  assign same[1]  = original_start_clamp == mutant_start_clamp;
  assign same[2]  = original_settings == mutant_settings;
  assign same[3]  = original_fir_a == mutant_fir_a;
  assign same[4]  = original_fir_b == mutant_fir_b;
  assign same[5]  = original_hilbert == mutant_hilbert;
  assign same[6]  = original_gain_trim == mutant_gain_trim;
  assign same[7]  = original_valid == mutant_valid;
  assign same[8]  = original_tag == mutant_tag;
  assign same[9]  = original_index == mutant_index;
  assign same[10] = original_item == mutant_item;
  assign same[11] = original_final == mutant_final;
  assign same[12] = original_gained == mutant_gained;
  assign same[13] = original_ungained == mutant_ungained;
  assign same[14] = original_sample == mutant_sample;
  assign same[15] = original_key == mutant_key;

  always_comb begin
    assert (&same);
  end

endmodule
