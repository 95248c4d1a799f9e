// Miter of npa_regs_shadow against its mutant m01, whose active TCG tables agree from the first commit.
module npa_regs_shadow_m01_miter
  import npa_pkg::*;
  import npa_regs_pkg::*;
  import npa_m01_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,

    localparam int unsigned NumHil = hil_coefs(CLK_PER_SAMPLE)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   write_i,
    input reg_sel_e               sel_i,
    input logic     [RegIdxW-1:0] idx_i,
    input logic     [  AxiDw-1:0] wdata_i,
    input logic     [  AxiDw-1:0] byte_mask_i,
    input logic                   commit_i
);

  // OUTPUTS OF BOTH COPIES
  logic       [    AxiDw-1:0]            original_rdata;
  logic       [    AxiDw-1:0]            mutant_rdata;
  logic                                  original_start_clamp;
  logic                                  mutant_start_clamp;
  settings_t                             original_settings;
  settings_t                             mutant_settings;
  logic       [  FirHalf-1:0][CoefW-1:0] original_fir_a;
  logic       [  FirHalf-1:0][CoefW-1:0] mutant_fir_a;
  logic       [  FirHalf-1:0][CoefW-1:0] original_fir_b;
  logic       [  FirHalf-1:0][CoefW-1:0] mutant_fir_b;
  logic       [   NumHil-1:0][CoefW-1:0] original_hilbert;
  logic       [   NumHil-1:0][CoefW-1:0] mutant_hilbert;
  tcg_point_t [TcgPoints-1:0]            original_tcg;
  tcg_point_t [TcgPoints-1:0]            mutant_tcg;
  logic       [      NCH-1:0][     15:0] original_gain_trim;
  logic       [      NCH-1:0][     15:0] mutant_gain_trim;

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

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // FIRST COMMIT
  // Until the first commit after a reset each copy holds its own reset table, and from then on
  // both hold the same table. The TCG stage half (npa_post_tcg_m01_miter) assumes exactly this.
  logic committed_q = 1'b0;
  logic committed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else if (commit_i) begin
      committed_q <= 1'b1;
    end
  end

  assign committed = committed_q && rst_ni;

  // EQUAL OUTPUTS
  logic [7:0] same;

  assign same[0] = original_rdata == mutant_rdata;
  assign same[1] = original_start_clamp == mutant_start_clamp;
  assign same[2] = original_settings == mutant_settings;
  assign same[3] = original_fir_a == mutant_fir_a;
  assign same[4] = original_fir_b == mutant_fir_b;
  assign same[5] = original_hilbert == mutant_hilbert;
  assign same[6] = original_gain_trim == mutant_gain_trim;
  assign same[7] = committed ? original_tcg == mutant_tcg
      : original_tcg == OriginalResetTable && mutant_tcg == MutantResetTable;

  always_comb begin
    assert (&same);
  end

endmodule
