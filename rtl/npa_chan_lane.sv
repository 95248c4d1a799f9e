// One channel: DC removal, gain trim, row packing and the banked delay RAM.
`include "npa_assert.svh"

module npa_chan_lane
  import npa_pkg::*;
#(
    parameter int unsigned ADC_W     = 12,
    parameter int unsigned DLY_DEPTH = 1024,

    localparam int unsigned DlyAw = $clog2(DLY_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // SAMPLE PIPELINE
    input logic             strobe_i,
    input logic [ADC_W-1:0] adc_i,
    input logic             dc_valid_i,      // sample in the subtract stage
    input logic [      3:0] dc_shift_i,      // k of the sample in the subtract stage
    input logic             mul_valid_i,     // sample in the multiply stage
    input logic [      3:0] mul_dc_shift_i,  // k of the sample in the multiply stage
    input logic [     15:0] gain_i,
    input logic             round_valid_i,
    input logic             pack_valid_i,    // processed sample ready for the row
    input logic [DlyAw-1:0] pack_wall_i,     // its wall index modulo the buffer

    // WINDOW READ
    input  logic                          rd_valid_i,
    input  logic [DlyAw-1:0]              rd_addr_i,
    input  logic [      3:0]              rd_zero_i,
    output logic [      3:0][SampleW-1:0] win_o
);

  localparam int unsigned RowSamples = 4;
  localparam int unsigned RowW = RowSamples * SampleW;
  localparam int unsigned BankDepth = DLY_DEPTH / 8;
  localparam int unsigned BankAw = DlyAw - 3;
  localparam int unsigned SlotW = 2;
  localparam int unsigned DcW = 32;
  localparam int unsigned DiffW = DcW + 1;
  localparam int unsigned DcOutW = SampleW + 1;
  localparam int unsigned TrimGainW = 16;
  localparam int unsigned TrimW = DcOutW + TrimGainW;
  localparam int unsigned TrimFracW = 14;
  localparam int unsigned RoundW = TrimW - TrimFracW;
  localparam int unsigned SpanW = 2 * RowSamples;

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

  // ROW PACKING
  logic [     SlotW-1:0]              pack_slot;
  logic                               pack_bank;
  logic [    BankAw-1:0]              pack_addr;
  logic                               row_write;
  logic [RowSamples-2:0][SampleW-1:0] row_q;
  logic [      RowW-1:0]              row_data;

  assign pack_slot = pack_wall_i[SlotW-1:0];
  assign pack_bank = pack_wall_i[SlotW];
  assign pack_addr = pack_wall_i[DlyAw-1:SlotW+1];
  assign row_write = pack_valid_i && pack_slot == SlotW'(RowSamples - 1);
  assign row_data  = {sample_q, row_q};

  always_ff @(posedge clk_i) begin
    if (pack_valid_i && !row_write) begin
      row_q[pack_slot] <= sample_q;
    end
  end

  // READ ADDRESSES
  // Tap 0 lies in row r and the window ends in row r + 1, so an odd r reads the next even row.
  logic [DlyAw-SlotW-1:0]             read_row;
  logic [     BankAw-1:0]             read_half;
  logic [            1:0][BankAw-1:0] read_addr;

  assign read_row     = rd_addr_i[DlyAw-1:SlotW];
  assign read_half    = read_row[DlyAw-SlotW-1:1];
  assign read_addr[0] = read_row[0] ? read_half + 1'b1 : read_half;
  assign read_addr[1] = read_half;

  // DELAY RAM BANKS
  logic [1:0][RowW-1:0] bank_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_write;

    assign bank_write = row_write && pack_bank == 1'(bank);

    npa_ram_1r1w #(
        .WIDTH(RowW),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_write),
        .waddr_i(pack_addr),
        .wdata_i(row_data),
        .re_i   (rd_valid_i),
        .raddr_i(read_addr[bank]),
        .rdata_o(bank_data[bank])
    );

    `NPA_ASSERT(read_write_apart_a, !(bank_write && rd_valid_i && read_addr[bank] == pack_addr))
  end

  // WINDOW SELECT
  logic                          read_valid_q;
  logic                          read_swap_q;
  logic [SlotW-1:0]              read_offset_q;
  logic [      3:0]              read_zero_q;
  logic [SpanW-1:0][SampleW-1:0] span;
  logic [      3:0][SampleW-1:0] win_q;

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
      read_offset_q <= rd_addr_i[SlotW-1:0];
      read_zero_q   <= rd_zero_i;
    end
  end

  assign span = read_swap_q ? {bank_data[0], bank_data[1]} : {bank_data[1], bank_data[0]};

  // Masked taps are muxed to zero, so never-written RAM rows cannot reach the sum.
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      for (int tap = 0; tap < 4; tap++) begin
        win_q[tap] <= read_zero_q[tap] ? '0 : span[3'(read_offset_q)+3'(tap)];
      end
    end
  end

  assign win_o = win_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(lane_depth_a, DLY_DEPTH >= 16 && (DLY_DEPTH & (DLY_DEPTH - 1)) == 0)
  `NPA_ASSERT_INIT(lane_adc_w_a, ADC_W >= 2 && ADC_W <= SampleW)
  `NPA_ASSERT(dc_stage_order_a, mul_valid_i |-> $past(dc_valid_i))
  `NPA_ASSERT(round_stage_order_a, round_valid_i |-> $past(mul_valid_i))
  `NPA_ASSERT(pack_stage_order_a, pack_valid_i |-> $past(round_valid_i))
  `NPA_ASSERT_KNOWN(sample_known_a, pack_valid_i ? sample_q : '0)

endmodule
