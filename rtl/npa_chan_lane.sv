// One channel: DC removal and gain trim, row packing and the banked delay RAM.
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
  localparam int unsigned SpanW = 2 * RowSamples;

  // DC REMOVAL AND GAIN TRIM
  logic signed [SampleW-1:0] trimmed;

  npa_chan_trim #(
      .ADC_W(ADC_W)
  ) u_trim (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strobe_i      (strobe_i),
      .adc_i         (adc_i),
      .gain_i        (gain_i),
      .dc_valid_i    (dc_valid_i),
      .dc_shift_i    (dc_shift_i),
      .mul_valid_i   (mul_valid_i),
      .mul_dc_shift_i(mul_dc_shift_i),
      .round_valid_i (round_valid_i),
      .sample_o      (trimmed)
  );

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
  assign row_data  = {trimmed, row_q};

  always_ff @(posedge clk_i) begin
    if (pack_valid_i && !row_write) begin
      row_q[pack_slot] <= trimmed;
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
  `NPA_ASSERT(pack_stage_order_a, pack_valid_i |-> $past(round_valid_i))
  `NPA_ASSERT_KNOWN(sample_known_a, pack_valid_i ? trimmed : '0)

endmodule
