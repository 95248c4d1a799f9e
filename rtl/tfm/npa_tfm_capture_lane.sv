// One capture lane: DC removal and gain trim, Hilbert FIR, row packing and the A-scan banks.
`include "npa_assert.svh"

module npa_tfm_capture_lane
  import npa_tfm_pkg::*;
#(
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned ASCAN_DEPTH    = 2048,

    localparam int unsigned Mults  = (HilCoefs + CLK_PER_SAMPLE - 1) / CLK_PER_SAMPLE,
    localparam int unsigned IndexW = $clog2(ASCAN_DEPTH),
    localparam int unsigned BankAw = IndexW - 3
) (
    input logic clk_i,
    input logic rst_ni,

    // DC REMOVAL AND GAIN TRIM
    input logic             strobe_i,
    input logic [ADC_W-1:0] adc_i,
    input logic [GainW-1:0] gain_i,
    input logic             trim_dc_valid_i,
    input logic [      3:0] trim_dc_shift_i,
    input logic             trim_mul_valid_i,
    input logic             trim_round_valid_i,

    // HILBERT FIR
    input logic                                    hil_shift_i,        // sample enters the line
    input logic                                    hil_next_valid_i,   // pre-add runs next cycle
    input logic [CLK_PER_SAMPLE-1:0]               hil_next_phase_i,   // its phase, one-hot
    input logic [         Mults-1:0]               hil_next_old_ok_i,  // its older taps filled
    input logic [         Mults-1:0][HilCoefW-1:0] hil_coef_i,         // of this pre-add phase
    input logic                                    hil_out_valid_i,    // tree sum is ready

    // ROW WRITE
    input logic              wr_valid_i,  // analytic sample of the output stage is captured
    input logic [       1:0] wr_slot_i,
    input logic              wr_bank_i,
    input logic [BankAw-1:0] wr_addr_i,

    // WINDOW READ
    input  logic              rd_valid_i,
    input  logic [IndexW-1:0] rd_index_i,
    input  logic [       1:0] rd_zero_i,
    output logic [2*IqW-1:0]  win_o
);

  localparam int unsigned LineLen = 2 * HilDelay + 1;
  localparam int unsigned PairW = SampleW + 1;
  localparam int unsigned ProdW = PairW + HilCoefW;
  localparam int unsigned AccW = ProdW + $clog2(CLK_PER_SAMPLE);
  localparam int unsigned Levels = (Mults > 1) ? $clog2(Mults) : 0;
  localparam int unsigned SumW = AccW + Levels;
  localparam int unsigned HilFracW = 15;
  localparam int unsigned ScaledW = SumW - HilFracW;
  localparam int unsigned BankDepth = ASCAN_DEPTH / 8;
  localparam int unsigned SpanSamples = 2 * RowSamples;

  localparam logic signed [AccW-1:0] HilRound = AccW'(1) <<< (HilFracW - 1);
  localparam logic signed [ScaledW-1:0] SampleMax = ScaledW'(2 ** (SampleW - 1) - 1);
  localparam logic signed [ScaledW-1:0] SampleMin = -ScaledW'(2 ** (SampleW - 1));

  // DC REMOVAL AND GAIN TRIM
  // The lane keeps its own copy of the multiply-stage DC shift, because one shared copy would
  // drive the estimate update shifters of every lane.
  (* keep *)logic [3:0] mul_dc_shift_q;
  logic signed [SampleW-1:0] trimmed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_dc_shift_q <= '0;
    end else begin
      mul_dc_shift_q <= trim_dc_shift_i;
    end
  end

  npa_chan_trim #(
      .ADC_W(ADC_W)
  ) u_trim (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strobe_i      (strobe_i),
      .adc_i         (adc_i),
      .gain_i        (gain_i),
      .dc_valid_i    (trim_dc_valid_i),
      .dc_shift_i    (trim_dc_shift_i),
      .mul_valid_i   (trim_mul_valid_i),
      .mul_dc_shift_i(mul_dc_shift_q),
      .round_valid_i (trim_round_valid_i),
      .sample_o      (trimmed)
  );

  // DELAY LINE
  // Entry j holds z[N - j] for the newest sample N. The line is not reset. An older tap that no
  // sample has reached since reset is masked by its fill flag, so it reads as zero. Newer taps
  // and the centre tap of a captured sample always hold samples taken since reset.
  logic signed [SampleW-1:0] line_q[LineLen];

  always_ff @(posedge clk_i) begin
    if (hil_shift_i) begin
      line_q[0] <= trimmed;
      for (int tap = 1; tap < LineLen; tap++) begin
        line_q[tap] <= line_q[tap-1];
      end
    end
  end

  // PHASE AND COEFFICIENT COPIES
  // Every lane registers its own phase and coefficients, because one shared copy would reach
  // thousands of mux and multiplier inputs. The keep attribute stops synthesis from merging
  // the copies.
  (* keep *)logic                                pre_valid_q;
  (* keep *)logic [CLK_PER_SAMPLE-1:0]           pre_phase_q;
  (* keep *)logic [         Mults-1:0]           old_ok_q;
  (* keep *)logic [         Mults-1:0][HilCoefW-1:0] coef_q;
  (* keep *)logic                                mul_valid_q;
  (* keep *)logic                                mul_first_q;
  (* keep *)logic                                acc_valid_q;
  (* keep *)logic                                acc_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_phase_q <= '0;
      old_ok_q    <= '0;
      mul_valid_q <= 1'b0;
      mul_first_q <= 1'b0;
      acc_valid_q <= 1'b0;
      acc_first_q <= 1'b0;
    end else begin
      pre_valid_q <= hil_next_valid_i;
      pre_phase_q <= hil_next_phase_i;
      old_ok_q    <= hil_next_old_ok_i;
      mul_valid_q <= pre_valid_q;
      mul_first_q <= pre_valid_q && pre_phase_q[0];
      acc_valid_q <= mul_valid_q;
      acc_first_q <= mul_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_valid_q) begin
      coef_q <= hil_coef_i;
    end
  end

  // PRE-ADD
  // Multiplier m takes coefficient k = phase * Mults + m, the pair z[W - 2k - 1] - z[W + 2k + 1]
  // with W = N - H.
  logic signed [SampleW-1:0] old_tap [Mults];
  logic signed [SampleW-1:0] new_tap [Mults];
  logic signed [  PairW-1:0] pair_q  [Mults];
  logic signed [SampleW-1:0] inphase_pre_q;

  always_comb begin
    for (int m = 0; m < Mults; m++) begin
      old_tap[m] = '0;
      new_tap[m] = '0;
      for (int phase = 0; phase < CLK_PER_SAMPLE; phase++) begin
        if (pre_phase_q[phase] && phase * Mults + m < HilCoefs) begin
          old_tap[m] |= line_q[HilDelay+1+2*(phase*Mults+m)];
          new_tap[m] |= line_q[HilDelay-1-2*(phase*Mults+m)];
        end
      end
      if (!old_ok_q[m]) begin
        old_tap[m] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_valid_q) begin
      for (int m = 0; m < Mults; m++) begin
        pair_q[m] <= PairW'(old_tap[m]) - PairW'(new_tap[m]);
      end
    end
    if (pre_valid_q && pre_phase_q[0]) begin
      inphase_pre_q <= line_q[HilDelay];
    end
  end

  // MULTIPLY
  logic signed [ProdW-1:0] prod_q[Mults];

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      for (int m = 0; m < Mults; m++) begin
        prod_q[m] <= ProdW'(pair_q[m]) * ProdW'($signed(coef_q[m]));
      end
    end
  end

  // ACCUMULATE
  // The rounding constant enters with the first product of multiplier 0, so the sum needs no
  // separate rounding adder.
  logic        [Mults-1:0][AccW-1:0] acc_q;
  logic signed [SampleW-1:0]         inphase_acc_q;

  always_ff @(posedge clk_i) begin
    if (acc_valid_q) begin
      for (int m = 0; m < Mults; m++) begin
        if (acc_first_q) begin
          acc_q[m] <= AccW'(prod_q[m]) + ((m == 0) ? HilRound : '0);
        end else begin
          acc_q[m] <= $signed(acc_q[m]) + AccW'(prod_q[m]);
        end
      end
    end
    if (acc_valid_q && acc_first_q) begin
      inphase_acc_q <= inphase_pre_q;
    end
  end

  // ADDER TREE
  // The tree runs every cycle. The in-phase sample follows it level by level from the cycle in
  // which the last product has been accumulated.
  logic signed [SumW-1:0] sum;
  logic signed [SampleW-1:0] inphase_tree_q[Levels+1];

  npa_adder_tree #(
      .N    (Mults),
      .W_IN (AccW),
      .W_OUT(SumW)
  ) u_tree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in_i  (acc_q),
      .sum_o (sum)
  );

  assign inphase_tree_q[0] = inphase_acc_q;

  for (genvar level = 1; level <= Levels; level++) begin : g_inphase
    always_ff @(posedge clk_i) begin
      inphase_tree_q[level] <= inphase_tree_q[level-1];
    end
  end

  // SCALE AND SATURATE
  logic signed [ScaledW-1:0] scaled;
  logic        [    IqW-1:0] iq_q;

  assign scaled = ScaledW'(sum >>> HilFracW);

  always_ff @(posedge clk_i) begin
    if (hil_out_valid_i) begin
      iq_q[SampleW-1:0] <= inphase_tree_q[Levels];
      if (scaled > SampleMax) begin
        iq_q[IqW-1:SampleW] <= SampleMax[SampleW-1:0];
      end else if (scaled < SampleMin) begin
        iq_q[IqW-1:SampleW] <= SampleMin[SampleW-1:0];
      end else begin
        iq_q[IqW-1:SampleW] <= scaled[SampleW-1:0];
      end
    end
  end

  // ROW PACKING
  logic                               row_write;
  logic [RowSamples-2:0][    IqW-1:0] row_q;
  logic [        RowW-1:0]            row_data;

  assign row_write = wr_valid_i && wr_slot_i == 2'(RowSamples - 1);
  assign row_data  = {iq_q, row_q};

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && !row_write) begin
      row_q[wr_slot_i] <= iq_q;
    end
  end

  // READ ADDRESSES
  // Sample k lies in row r and sample k + 1 in row r or r + 1, which has the other parity, so an
  // odd r reads the next even row from bank 0.
  logic [IndexW-3:0]             read_row;
  logic [BankAw-1:0]             read_half;
  logic [       1:0][BankAw-1:0] read_addr;

  assign read_row     = rd_index_i[IndexW-1:2];
  assign read_half    = read_row[IndexW-3:1];
  assign read_addr[0] = read_row[0] ? read_half + 1'b1 : read_half;
  assign read_addr[1] = read_half;

  // A-SCAN BANKS
  logic [1:0][RowW-1:0] bank_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_write;

    assign bank_write = row_write && wr_bank_i == 1'(bank);

    npa_ram_1rw #(
        .WIDTH(RowW),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (bank_write || rd_valid_i),
        .we_i   (bank_write),
        .addr_i (bank_write ? wr_addr_i : read_addr[bank]),
        .wdata_i(row_data),
        .rdata_o(bank_data[bank])
    );

    `NPA_ASSERT(bank_one_access_a, !(bank_write && rd_valid_i))
  end

  // WINDOW SELECT
  logic                                read_valid_q;
  logic                                read_swap_q;
  logic [           1:0]               read_offset_q;
  logic [           1:0]               read_zero_q;
  logic [SpanSamples-1:0][    IqW-1:0] span;
  logic [           1:0][    IqW-1:0] win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      read_swap_q   <= read_row[0];
      read_offset_q <= rd_index_i[1:0];
      read_zero_q   <= rd_zero_i;
    end
  end

  assign span = read_swap_q ? {bank_data[0], bank_data[1]} : {bank_data[1], bank_data[0]};

  // Flagged samples are muxed to zero, so rows outside the capture never reach the sum.
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      for (int sample = 0; sample < 2; sample++) begin
        win_q[sample] <= read_zero_q[sample] ? '0 : span[3'(read_offset_q)+3'(sample)];
      end
    end
  end

  assign win_o = win_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(lane_depth_a,
                   ASCAN_DEPTH >= 64 && (ASCAN_DEPTH & (ASCAN_DEPTH - 1)) == 0)
  `NPA_ASSERT_INIT(lane_mults_a, Mults * CLK_PER_SAMPLE >= HilCoefs)
  `NPA_ASSERT(pre_stage_order_a, pre_valid_q && pre_phase_q[0] |-> $past(hil_shift_i))
  `NPA_ASSERT(phase_one_hot_a, pre_valid_q |-> $onehot(pre_phase_q))
  `NPA_ASSERT(output_stage_order_a, hil_out_valid_i |-> $past(acc_valid_q, Levels + 1))
  `NPA_ASSERT(write_after_output_a, wr_valid_i |-> $past(hil_out_valid_i))
  `NPA_ASSERT_KNOWN(iq_known_a, wr_valid_i ? iq_q : '0)

endmodule
