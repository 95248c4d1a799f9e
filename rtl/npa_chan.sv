// Channel lanes, wall sample counter and ADC strobe checks.
`include "npa_assert.svh"

module npa_chan
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned DLY_DEPTH      = 1024,

    localparam int unsigned DlyAw = $clog2(DLY_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC AND SETTINGS
    input logic                      adc_strobe_i,
    input logic [NCH-1:0][ADC_W-1:0] adc_data_i,
    input logic [NCH-1:0]            adc_ovr_i,
    input logic [    3:0]            dc_shift_i,
    input logic [NCH-1:0][     15:0] gain_trim_i,

    // WALL INDEX AND EVENTS
    output logic [WallW-1:0] wall_o,
    output logic             ovr_strobe_o,
    output logic [  NCH-1:0] ovr_ch_o,
    output logic             ev_strobe_err_o,

    // WINDOW READ
    input  logic                                   rd_valid_i,
    input  logic [NCH-1:0][DlyAw-1:0]              rd_addr_i,
    input  logic [NCH-1:0][      3:0]              rd_zero_i,
    output logic                                   win_valid_o,
    output logic [NCH-1:0][      3:0][SampleW-1:0] win_o
);

  localparam int unsigned GapW = $clog2(CLK_PER_SAMPLE + 1);
  localparam logic [GapW-1:0] GapFull = GapW'(CLK_PER_SAMPLE);

  // WALL COUNTER
  logic [WallW-1:0] wall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wall_q <= '0;
    end else if (adc_strobe_i) begin
      wall_q <= wall_q + 1'b1;
    end
  end

  assign wall_o = wall_q;

  // STROBE SPACING
  logic [GapW-1:0] gap_q;
  logic            strobe_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q        <= GapFull;
      strobe_err_q <= 1'b0;
    end else begin
      strobe_err_q <= adc_strobe_i && gap_q < GapFull;
      if (adc_strobe_i) begin
        gap_q <= GapW'(1);
      end else if (gap_q != GapFull) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  assign ev_strobe_err_o = strobe_err_q;

  // OVERRANGE
  logic [NCH-1:0] ovr_ch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_ch_q <= '0;
    end else begin
      ovr_ch_q <= adc_strobe_i ? adc_ovr_i : '0;
    end
  end

  assign ovr_strobe_o = adc_strobe_i && |adc_ovr_i;
  assign ovr_ch_o     = ovr_ch_q;

  // SAMPLE PIPELINE CONTROL
  logic             dc_valid_q;
  logic             mul_valid_q;
  logic             round_valid_q;
  logic             pack_valid_q;
  logic [      3:0] dc_shift_q;
  logic [      3:0] mul_dc_shift_q;
  logic [DlyAw-1:0] dc_wall_q;
  logic [DlyAw-1:0] mul_wall_q;
  logic [DlyAw-1:0] round_wall_q;
  logic [DlyAw-1:0] pack_wall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_valid_q     <= 1'b0;
      mul_valid_q    <= 1'b0;
      round_valid_q  <= 1'b0;
      pack_valid_q   <= 1'b0;
      dc_shift_q     <= '0;
      mul_dc_shift_q <= '0;
      dc_wall_q      <= '0;
      mul_wall_q     <= '0;
      round_wall_q   <= '0;
      pack_wall_q    <= '0;
    end else begin
      dc_valid_q     <= adc_strobe_i;
      mul_valid_q    <= dc_valid_q;
      round_valid_q  <= mul_valid_q;
      pack_valid_q   <= round_valid_q;
      mul_dc_shift_q <= dc_shift_q;
      mul_wall_q     <= dc_wall_q;
      round_wall_q   <= mul_wall_q;
      pack_wall_q    <= round_wall_q;
      if (adc_strobe_i) begin
        dc_shift_q <= dc_shift_i;
        dc_wall_q  <= wall_q[DlyAw-1:0];
      end
    end
  end

  // LANES
  for (genvar lane = 0; lane < NCH; lane++) begin : g_lane
    npa_chan_lane #(
        .ADC_W    (ADC_W),
        .DLY_DEPTH(DLY_DEPTH)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .strobe_i      (adc_strobe_i),
        .adc_i         (adc_data_i[lane]),
        .dc_valid_i    (dc_valid_q),
        .dc_shift_i    (dc_shift_q),
        .mul_valid_i   (mul_valid_q),
        .mul_dc_shift_i(mul_dc_shift_q),
        .gain_i        (gain_trim_i[lane]),
        .round_valid_i (round_valid_q),
        .pack_valid_i  (pack_valid_q),
        .pack_wall_i   (pack_wall_q),
        .rd_valid_i    (rd_valid_i),
        .rd_addr_i     (rd_addr_i[lane]),
        .rd_zero_i     (rd_zero_i[lane]),
        .win_o         (win_o[lane])
    );
  end

  // WINDOW VALID
  logic [ChanRdLat-1:0] win_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= '0;
    end else begin
      win_valid_q <= {win_valid_q[ChanRdLat-2:0], rd_valid_i};
    end
  end

  assign win_valid_o = win_valid_q[ChanRdLat-1];

  // STAGING COUNT
  // Counted apart from the wall index, so a dropped or doubled sample shows up as a slot mismatch.
  logic [1:0] staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (pack_valid_q) begin
      staged_q <= staged_q + 1'b1;
    end
  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(nch_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(cps_a, CLK_PER_SAMPLE >= 2 && CLK_PER_SAMPLE <= 8)
  `NPA_ASSERT_INIT(adc_w_a, ADC_W >= 10 && ADC_W <= SampleW)
  `NPA_ASSERT_INIT(depth_a,
                   DLY_DEPTH >= 256 && DLY_DEPTH <= 4096 && (DLY_DEPTH & (DLY_DEPTH - 1)) == 0)
  `NPA_ASSERT_INIT(read_latency_a, ChanRdLat == 2)
  `NPA_ASSERT(one_sample_per_strobe_a, pack_valid_q |-> staged_q == pack_wall_q[1:0])
  `NPA_ASSERT(strobe_reaches_row_a, adc_strobe_i && rst_ni |-> ##4 pack_valid_q)
  `NPA_ASSERT(window_latency_a, win_valid_o == $past(rd_valid_i, ChanRdLat))
  `NPA_ASSERT(window_known_a, win_valid_o |-> !$isunknown(win_o))
  `NPA_ASSERT(ovr_strobe_only_a, ovr_strobe_o |-> adc_strobe_i)
  `NPA_ASSERT_KNOWN(wall_known_a, wall_o)
  `NPA_ASSERT_KNOWN(strobe_err_known_a, ev_strobe_err_o)
  `NPA_ASSERT_KNOWN(ovr_ch_known_a, ovr_ch_o)
  `NPA_ASSERT_KNOWN(win_valid_known_a, win_valid_o)
  `NPA_COVER(strobe_err_c, ev_strobe_err_o)
  `NPA_COVER(row_write_c, pack_valid_q && pack_wall_q[1:0] == 2'd3)
  `NPA_COVER(window_read_c, rd_valid_i)

endmodule
