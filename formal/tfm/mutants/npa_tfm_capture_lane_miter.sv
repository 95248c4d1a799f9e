// Miter of npa_tfm_capture_lane against the mutant named by NPA_MUTANT, with the A-scan banks cut.
module npa_tfm_capture_lane_miter
  import npa_tfm_pkg::*;
#(
    parameter int unsigned CLK_PER_SAMPLE = 2,
    parameter int unsigned ADC_W          = 14,
    parameter int unsigned ASCAN_DEPTH    = 512,

    localparam int unsigned Mults  = (HilCoefs + CLK_PER_SAMPLE - 1) / CLK_PER_SAMPLE,
    localparam int unsigned IndexW = $clog2(ASCAN_DEPTH),
    localparam int unsigned BankAw = IndexW - 3
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    strobe_i,
    input logic [                     ADC_W-1:0]   adc_i,
    input logic [                     GainW-1:0]   gain_i,
    input logic                                    trim_dc_valid_i,
    input logic [                           3:0]   trim_dc_shift_i,
    input logic                                    trim_mul_valid_i,
    input logic                                    trim_round_valid_i,
    input logic                                    hil_shift_i,
    input logic                                    hil_next_valid_i,
    input logic [            CLK_PER_SAMPLE-1:0]   hil_next_phase_i,
    input logic [                     Mults-1:0]   hil_next_old_ok_i,
    input logic [Mults-1:0][HilCoefW-1:0]          hil_coef_i,
    input logic                                    hil_out_valid_i,
    input logic                                    wr_valid_i,
    input logic [                           1:0]   wr_slot_i,
    input logic                                    wr_bank_i,
    input logic [                    BankAw-1:0]   wr_addr_i,
    input logic                                    rd_valid_i,
    input logic [                    IndexW-1:0]   rd_index_i,
    input logic [                           1:0]   rd_zero_i
);

  // BOTH COPIES
  logic [2*IqW-1:0] original_win;
  logic [2*IqW-1:0] mutant_win;

  npa_tfm_capture_lane #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH)
  ) u_original (
      .*,
      .win_o(original_win)
  );

  `NPA_MUTANT #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH)
  ) u_mutant (
      .*,
      .win_o(mutant_win)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS AND BANK REQUESTS
  // The proof script removes the banks and gives both copies the same read data, so the
  // write requests and their data are compared here. Read addresses come from inputs only.
  logic [2:0] same;

  assign same[0] = original_win == mutant_win;
  assign same[1] = u_original.g_bank[0].bank_write == u_mutant.g_bank[0].bank_write
      && u_original.g_bank[1].bank_write == u_mutant.g_bank[1].bank_write;
  assign same[2] = !u_original.row_write || u_original.row_data == u_mutant.row_data;

  always_comb begin
    assert (&same);
  end

endmodule
