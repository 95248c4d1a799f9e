// Miter of npa_txc_chan against the mutant named by NPA_MUTANT, with the waveform memory cut.
module npa_txc_chan_miter
  import npa_txc_pkg::*;
#(
    parameter int unsigned DAC_W      = 12,
    parameter int unsigned WAVE_DEPTH = 256,

    localparam int unsigned WaveRows = WAVE_DEPTH / 4,
    localparam int unsigned WaveRowW = $clog2(WaveRows),
    localparam int unsigned RowBits  = 4 * DAC_W
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                next_we_i,
    input txc_load_t           next_i,
    input logic                fire_i,
    input logic [TxcEnW-1:0]   en_lead_i,
    input logic [TxcEnW-1:0]   en_tail_i,
    input logic                abort_i,
    input logic                wave_req_i,
    input logic                wave_we_i,
    input logic [WaveRowW-1:0] wave_row_i,
    input logic [ RowBits-1:0] wave_wdata_i
);

  // BOTH COPIES
  logic               original_busy;
  logic               original_clip;
  logic [DAC_W-1:0]   original_data;
  logic               original_en;
  logic [RowBits-1:0] original_rdata;
  logic               mutant_busy;
  logic               mutant_clip;
  logic [DAC_W-1:0]   mutant_data;
  logic               mutant_en;
  logic [RowBits-1:0] mutant_rdata;

  npa_txc_chan #(
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH)
  ) u_original (
      .*,
      .busy_o      (original_busy),
      .clip_o      (original_clip),
      .tx_data_o   (original_data),
      .tx_en_o     (original_en),
      .wave_rdata_o(original_rdata)
  );

  `NPA_MUTANT #(
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH)
  ) u_mutant (
      .*,
      .busy_o      (mutant_busy),
      .clip_o      (mutant_clip),
      .tx_data_o   (mutant_data),
      .tx_en_o     (mutant_en),
      .wave_rdata_o(mutant_rdata)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS AND MEMORY REQUESTS
  // The proof script removes the waveform memory and gives both copies the same read data, so
  // the requests are compared here. The write data is the shared input wave_wdata_i.
  logic [7:0] same;

  assign same[0] = original_busy == mutant_busy;
  assign same[1] = original_clip == mutant_clip;
  assign same[2] = original_data == mutant_data;
  assign same[3] = original_en == mutant_en;
  assign same[4] = original_rdata == mutant_rdata;
  assign same[5] = u_original.ram_ce == u_mutant.ram_ce;
  assign same[6] = !u_original.ram_ce || u_original.ram_we == u_mutant.ram_we;
  assign same[7] = !u_original.ram_ce || u_original.ram_addr == u_mutant.ram_addr;

  always_comb begin
    assert (&same);
  end

endmodule
