// One transmit element: waveform memory, row reader, start and enable timing, interpolator.
`include "npa_assert.svh"

module npa_txc_chan
  import npa_txc_pkg::*;
#(
    parameter int unsigned DAC_W      = 12,
    parameter int unsigned WAVE_DEPTH = 1024,

    localparam int unsigned WaveRows = WAVE_DEPTH / 4,
    localparam int unsigned WaveRowW = $clog2(WaveRows),
    localparam int unsigned RowBits  = 4 * DAC_W
) (
    input logic clk_i,
    input logic rst_ni,

    // NEXT SHOT
    input logic      next_we_i,
    input txc_load_t next_i,

    // SHOT
    input  logic              fire_i,
    input  logic [TxcEnW-1:0] en_lead_i,
    input  logic [TxcEnW-1:0] en_tail_i,
    input  logic              abort_i,
    output logic              busy_o,
    output logic              clip_o,
    output logic [ DAC_W-1:0] tx_data_o,
    output logic              tx_en_o,

    // WAVEFORM MEMORY
    input  logic                wave_req_i,
    input  logic                wave_we_i,
    input  logic [WaveRowW-1:0] wave_row_i,
    input  logic [ RowBits-1:0] wave_wdata_i,
    output logic [ RowBits-1:0] wave_rdata_o
);

  localparam int unsigned DelayIntW = TxcDelayW - TxcDelayFracW;
  localparam int unsigned LongestShot = (1 << DelayIntW) + (1 << TxcEnW) + WAVE_DEPTH
                                        + (1 << TxcEnW) + TxcTTx;
  localparam int unsigned TimeW = $clog2(LongestShot);

  // Cycles after the fire at which each event is registered, for S = floor(D) + EN_LEAD.
  localparam int unsigned EnRiseAt = TxcTTx - 2;  // enable high from floor(D) + 11
  localparam int unsigned PlayAt = 2;  // first row read at S + 3, word -1 at S + 11
  localparam int unsigned TailAt = TxcTTx + 1 - PlayAt;  // enable low after S + L + 13 + EN_TAIL

  // NEXT SHOT
  txc_load_t next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (next_we_i) begin
      next_q <= next_i;
    end
  end

  // SHOT TIMING
  // One counter runs from the fire, and each event is an equality with a time set at the fire.
  logic [DelayIntW-1:0] delay_int;
  logic                 start;
  logic                 silent;
  logic                 active_q;
  logic [    TimeW-1:0] elapsed_q;
  logic [    TimeW-1:0] en_rise_q;
  logic [    TimeW-1:0] play_at_q;
  logic [    TimeW-1:0] tail_span_q;
  logic [    TimeW-1:0] en_fall_q;
  logic                 tx_en_q;
  logic                 play_start;
  logic                 en_rise;
  logic                 en_fall;

  assign delay_int = next_q.delay[TxcDelayW-1:TxcDelayFracW];
  assign start = fire_i && !abort_i;
  assign silent = (next_q.weight == '0);
  assign en_rise = active_q && (elapsed_q == en_rise_q);
  assign en_fall = active_q && (elapsed_q == en_fall_q);
  assign play_start = active_q && (elapsed_q == play_at_q);

  // The fall time is summed in the cycle after the fire and is first compared at L + 13.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_rise_q   <= '0;
      play_at_q   <= '0;
      tail_span_q <= '0;
      en_fall_q   <= '0;
    end else begin
      if (start) begin
        en_rise_q   <= TimeW'(delay_int) + TimeW'(EnRiseAt);
        play_at_q   <= TimeW'(delay_int) + TimeW'(en_lead_i) + TimeW'(PlayAt);
        tail_span_q <= TimeW'(next_q.desc.length) + TimeW'(en_tail_i) + TimeW'(TailAt);
      end
      en_fall_q <= play_at_q + tail_span_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      elapsed_q <= '0;
      tx_en_q   <= 1'b0;
    end else if (abort_i) begin
      active_q  <= 1'b0;
      elapsed_q <= '0;
      tx_en_q   <= 1'b0;
    end else if (start) begin
      active_q  <= !silent;
      elapsed_q <= TimeW'(1);
      tx_en_q   <= 1'b0;
    end else if (active_q) begin
      elapsed_q <= elapsed_q + TimeW'(1);
      if (en_fall) begin
        active_q <= 1'b0;
        tx_en_q  <= 1'b0;
      end else if (en_rise) begin
        tx_en_q <= 1'b1;
      end
    end
  end

  // ROW READER
  // Row r is read when ph_q is 0, lands in row_q two cycles later and is streamed in the four
  // cycles with ph_q at 2, 3, 0 and 1. The stream runs L + 3 cycles for words -1 to L + 1 and
  // sends zeros from sample L on.
  logic                play_q;
  logic [         1:0] ph_q;
  logic [         1:0] lead_in_q;
  logic [WaveRowW-1:0] row_addr_q;
  logic [ TxcLenW-1:0] rows_left_q;
  logic                stream_q;
  logic [ TxcLenW-1:0] stream_left_q;
  logic                play_read;

  assign play_read = play_q && (ph_q == 2'd0) && (rows_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_q    <= 1'b0;
      ph_q      <= '0;
      lead_in_q <= '0;
      stream_q  <= 1'b0;
    end else if (abort_i || start) begin
      play_q    <= 1'b0;
      ph_q      <= '0;
      lead_in_q <= '0;
      stream_q  <= 1'b0;
    end else begin
      lead_in_q <= {lead_in_q[0], play_start};
      if (play_start) begin
        play_q <= 1'b1;
        ph_q   <= '0;
      end else if (play_q) begin
        ph_q <= ph_q + 2'd1;
      end
      if (lead_in_q[1]) begin
        stream_q <= 1'b1;
      end else if (stream_q && stream_left_q == '0) begin
        stream_q <= 1'b0;
        play_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_addr_q    <= '0;
      rows_left_q   <= '0;
      stream_left_q <= '0;
    end else if (start) begin
      row_addr_q    <= WaveRowW'(next_q.desc.start_row);
      rows_left_q   <= TxcLenW'((14'(next_q.desc.length) + 14'd3) >> 2);
      stream_left_q <= next_q.desc.length + TxcLenW'(2);
    end else begin
      if (play_read) begin
        row_addr_q  <= row_addr_q + WaveRowW'(1);
        rows_left_q <= rows_left_q - TxcLenW'(1);
      end
      if (stream_q) begin
        stream_left_q <= stream_left_q - TxcLenW'(1);
      end
    end
  end

  // WAVEFORM MEMORY
  // Firmware reaches the memory only while the element is idle, so the shot owns the port
  // while active_q is set.
  logic                ram_ce;
  logic                ram_we;
  logic [WaveRowW-1:0] ram_addr;
  logic [ RowBits-1:0] ram_rdata;
  logic                read_q;
  logic [ RowBits-1:0] row_q;

  assign ram_ce   = active_q ? play_read : wave_req_i;
  assign ram_we   = !active_q && wave_we_i;
  assign ram_addr = active_q ? row_addr_q : wave_row_i;

  npa_ram_1rw #(
      .WIDTH(RowBits),
      .DEPTH(WaveRows)
  ) u_wave (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(wave_wdata_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_ce && !ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      row_q <= ram_rdata;
    end
  end

  assign wave_rdata_o = row_q;

  // SAMPLE SELECT
  logic        [      1:0] slot;
  logic signed [DAC_W-1:0] sample;

  assign slot   = ph_q - 2'd2;
  assign sample = (stream_q && stream_left_q > TxcLenW'(2)) ? row_q[slot*DAC_W+:DAC_W] : '0;

  // INTERPOLATOR
  npa_txc_interp #(
      .DAC_W(DAC_W)
  ) u_interp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fire_i        (start),
      .phase_i       (next_q.delay[TxcDelayFracW-1:0]),
      .weight_i      (next_q.weight),
      .abort_i       (abort_i),
      .sample_valid_i(stream_q),
      .sample_i      (sample),
      .word_o        (tx_data_o),
      .clip_o        (clip_o)
  );

  assign tx_en_o = tx_en_q;
  assign busy_o  = fire_i || active_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(chan_depth_a,
                   WAVE_DEPTH >= 256 && WAVE_DEPTH <= 4096 && (WAVE_DEPTH & (WAVE_DEPTH - 1)) == 0)
  `NPA_ASSERT(chan_fire_idle_a, fire_i |-> !active_q)
  `NPA_ASSERT(chan_wave_idle_a, wave_req_i |-> !active_q)
  `NPA_ASSERT(
      chan_length_a,
      start && !silent |-> next_q.desc.length != '0 && 32'(next_q.desc.start_row) * 4 + 32'(next_q.desc.length) <= WAVE_DEPTH)
  `NPA_ASSERT(chan_row_load_a, stream_q && read_q |-> ph_q == 2'd1)
  `NPA_ASSERT_KNOWN(chan_out_known_a, {tx_en_o, busy_o})

endmodule
