// Pulser fire strobes with a per-channel delay and a programmable width.
`include "npa_assert.svh"

module npa_tx
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM          = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 setup_txap_valid_i,
    input  logic                 setup_txap_tx_i,
    input  logic [NCH-1:0][31:0] setup_txap_i,
    input  logic [    7:0]       pulse_width_i,
    input  logic                 fire_i,
    output logic [NCH-1:0]       fire_o,
    output logic                 ev_tx_cut_o
);

  localparam int unsigned Rows = tx_rows(CLK_PER_SAMPLE, NBEAM);
  localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
  localparam int unsigned DelayW = 12;
  localparam int unsigned CountW = $clog2(TxWindow);
  localparam int unsigned LowW = CountW + 1;
  localparam logic [CountW-1:0] LastCount = CountW'(TxWindow - 1);
  localparam logic [RowW-1:0] LastRow = RowW'(Rows - 1);

  // NEXT SHOT
  logic [NCH-1:0][DelayW-1:0] next_delay_q;
  logic [NCH-1:0]             next_en_q;
  logic [NCH-1:0]             next_start;
  logic [NCH-1:0]             next_cut;
  logic [ DelayW:0]           cut_limit;

  // SHOT ROWS
  logic [Rows-1:0][NCH-1:0][DelayW-1:0] delay_q;
  logic [Rows-1:0][NCH-1:0]             en_q;
  logic [Rows-1:0]                      open_q;
  logic [Rows-1:0][ CountW-1:0]         count_q;  // pulse index of the next cycle
  logic [Rows-1:0][   LowW-1:0]         low_q;  // count minus pulse width, two's complement
  logic [RowW-1:0]                      row_q;  // row of the next shot, the oldest one
  logic [Rows-1:0][    NCH-1:0]         row_hit;

  // OUTPUT
  logic [NCH-1:0] fire_d;
  logic [NCH-1:0] fire_q;
  logic           cut_q;

  // TRANSMIT ROW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_delay_q <= '0;
      next_en_q    <= '0;
    end else if (setup_txap_valid_i && setup_txap_tx_i) begin
      for (int ch = 0; ch < NCH; ch++) begin
        next_delay_q[ch] <= setup_txap_i[ch][DelayW-1:0];
        next_en_q[ch]    <= setup_txap_i[ch][DelayW];
      end
    end
  end

  // FIRST PULSE AND CUT
  // A pulse is cut when delay + width passes the window end, checked as a compare of the
  // delay against one shared limit.
  assign cut_limit = (DelayW + 1)'(TxWindow) - (DelayW + 1)'(pulse_width_i);

  for (genvar ch = 0; ch < NCH; ch++) begin : g_next
    assign next_start[ch] = next_en_q[ch] && next_delay_q[ch] == '0 && pulse_width_i != '0;
    assign next_cut[ch]   = next_en_q[ch] && {1'b0, next_delay_q[ch]} > cut_limit;
  end

  // PULSE TIMING
  // Channel ch of a row is high for indices delay .. delay + width - 1, that is
  // low < delay <= count. The output is registered, so the compare looks at the
  // index of the next cycle.
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar ch = 0; ch < NCH; ch++) begin : g_ch
      assign row_hit[r][ch] = open_q[r] && en_q[r][ch] && delay_q[r][ch] <= count_q[r] &&
          $signed({1'b0, delay_q[r][ch]}) > $signed(low_q[r]);
    end
  end

  always_comb begin
    for (int ch = 0; ch < NCH; ch++) begin
      fire_d[ch] = fire_i && next_start[ch];
      for (int r = 0; r < Rows; r++) begin
        fire_d[ch] = fire_d[ch] || row_hit[r][ch];
      end
    end
  end

  // ROW CONTROL
  // Every row lives for the same number of cycles, so the row after the newest is free or
  // holds the oldest shot. A fire with every row open replaces that oldest shot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      count_q <= '0;
      low_q   <= '0;
      row_q   <= '0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        if (fire_i && row_q == RowW'(r)) begin
          open_q[r]  <= 1'b1;
          count_q[r] <= CountW'(1);
          low_q[r]   <= LowW'(1) - LowW'(pulse_width_i);
        end else if (open_q[r]) begin
          open_q[r]  <= count_q[r] != LastCount;
          count_q[r] <= count_q[r] + 1'b1;
          low_q[r]   <= low_q[r] + 1'b1;
        end
      end
      if (fire_i) begin
        row_q <= row_q == LastRow ? '0 : row_q + 1'b1;
      end
    end
  end

  // ROW DATA
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Rows; r++) begin
      if (fire_i && row_q == RowW'(r)) begin
        delay_q[r] <= next_delay_q;
        en_q[r]    <= next_en_q;
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q <= '0;
      cut_q  <= 1'b0;
    end else begin
      fire_q <= fire_d;
      cut_q  <= fire_i && |next_cut;
    end
  end

  assign fire_o      = fire_q;
  assign ev_tx_cut_o = cut_q;

  // ASSERTIONS
  localparam int unsigned GapMin = fire_gap_min(CLK_PER_SAMPLE, NBEAM);
  localparam int unsigned GapW = 16;

  logic [GapW-1:0] fire_gap_q;  // cycles since the last fire, saturating
  logic [GapW-1:0] short_age_q;  // cycles since the last fire closer than GapMin to its last
  logic            short_fire;
  logic            row_lost;
  logic [Rows-1:0] row_late;

  assign short_fire = fire_i && fire_gap_q < GapW'(GapMin);

  always_comb begin
    row_lost = 1'b0;
    for (int r = 0; r < Rows; r++) begin
      row_lost = row_lost || (fire_i && row_q == RowW'(r) && open_q[r] && count_q[r] != LastCount);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_gap_q  <= '1;
      short_age_q <= '1;
    end else begin
      if (fire_i) begin
        fire_gap_q <= GapW'(1);
      end else if (fire_gap_q != '1) begin
        fire_gap_q <= fire_gap_q + 1'b1;
      end
      if (short_fire) begin
        short_age_q <= GapW'(1);
      end else if (short_age_q != '1) begin
        short_age_q <= short_age_q + 1'b1;
      end
    end
  end

  // Row age, counted apart from the pulse index
  for (genvar r = 0; r < Rows; r++) begin : g_check
    logic [GapW-1:0] age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '1;
      end else if (fire_i && row_q == RowW'(r)) begin
        age_q <= GapW'(1);
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end

    assign row_late[r] = |row_hit[r] && count_q[r] > CountW'(TxWindow - 8);

    `NPA_ASSERT(row_window_a, open_q[r] == (age_q < GapW'(TxWindow)))
  end

  `NPA_ASSERT_INIT(nch_param_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(rows_param_a, Rows >= 1 && Rows * GapMin >= TxWindow - 1)
  `NPA_ASSERT_INIT(delay_param_a, (1 << DelayW) == TxWindow && GapMin < (1 << GapW) - 1)
  `NPA_ASSERT(fire_in_window_a, |fire_o |-> fire_gap_q <= GapW'(TxWindow))
  // A shot loses pulses only to a fire closer than GapMin to the one before, within its own
  // window, and only strobes that come early bring fires close enough for that.
  `NPA_ASSERT(row_kept_a, row_lost |-> short_fire || short_age_q < GapW'(TxWindow - 1))
  `NPA_ASSERT_KNOWN(fire_known_a, fire_o)
  `NPA_ASSERT_KNOWN(cut_known_a, ev_tx_cut_o)
  `NPA_COVER(cut_c, ev_tx_cut_o)
  `NPA_COVER(long_delay_c, |row_late)
  `NPA_COVER(rows_overlap_c, $countones(open_q) >= 2)
  `NPA_COVER(row_lost_c, row_lost)

endmodule
