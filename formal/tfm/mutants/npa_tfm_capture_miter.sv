// Miter of npa_tfm_capture against the mutant named by NPA_MUTANT, with the lanes cut.
module npa_tfm_capture_miter
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 16,
    parameter int unsigned CLK_PER_SAMPLE = 2,
    parameter int unsigned ADC_W          = 14,
    parameter int unsigned ASCAN_DEPTH    = 512,

    localparam int unsigned IndexW = $clog2(ASCAN_DEPTH)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 adc_strobe_i,
    input logic [     NCH-1:0][      ADC_W-1:0] adc_data_i,
    input logic [     NCH-1:0]                  adc_ovr_i,
    input logic [         3:0]                  dc_shift_i,
    input logic [     NCH-1:0][      GainW-1:0] gain_i,
    input logic [HilCoefs-1:0][   HilCoefW-1:0] hilbert_i,
    input logic [  StartW-1:0]                  start_i,
    input logic [ LengthW-1:0]                  length_i,
    input logic                                 cap_start_i,
    input logic                                 cap_first_i,
    input logic                                 cap_abort_i,
    input logic                                 rd_valid_i,
    input logic [     NCH-1:0][     IndexW-1:0] rd_index_i,
    input logic [     NCH-1:0][            1:0] rd_zero_i
);

  // BOTH COPIES
  logic                      original_done;
  logic                      original_ovr;
  logic [NCH-1:0][2*IqW-1:0] original_win;
  logic                      mutant_done;
  logic                      mutant_ovr;
  logic [NCH-1:0][2*IqW-1:0] mutant_win;

  npa_tfm_capture #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH)
  ) u_original (
      .*,
      .cap_done_o (original_done),
      .frame_ovr_o(original_ovr),
      .win_o      (original_win)
  );

  `NPA_MUTANT #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH)
  ) u_mutant (
      .*,
      .cap_done_o (mutant_done),
      .frame_ovr_o(mutant_ovr),
      .win_o      (mutant_win)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS AND LANE INPUTS
  // The proof script removes the lanes and gives both copies the same lane outputs, so every
  // signal that the unit drives into its lanes is compared here.
  logic [15:0] same;

  assign same[0]  = original_done == mutant_done;
  assign same[1]  = original_ovr == mutant_ovr;
  assign same[2]  = original_win == mutant_win;
  assign same[3]  = u_original.dc_valid_q == u_mutant.dc_valid_q;
  assign same[4]  = u_original.dc_shift_q == u_mutant.dc_shift_q;
  assign same[5]  = u_original.mul_valid_q == u_mutant.mul_valid_q;
  assign same[6]  = u_original.round_valid_q == u_mutant.round_valid_q;
  assign same[7]  = u_original.pack_valid_q == u_mutant.pack_valid_q;
  assign same[8]  = u_original.pre_run_d == u_mutant.pre_run_d;
  assign same[9]  = u_original.phase_one_hot_d == u_mutant.phase_one_hot_d;
  assign same[10] = u_original.old_ok_d == u_mutant.old_ok_d;
  assign same[11] = u_original.coef_sel == u_mutant.coef_sel;
  assign same[12] = u_original.hil_out_valid == u_mutant.hil_out_valid;
  assign same[13] = u_original.wr_valid == u_mutant.wr_valid;
  assign same[14] = u_original.wr_index_q == u_mutant.wr_index_q;
  assign same[15] = 1'b1;

  always_comb begin
    assert (&same);
  end

endmodule
