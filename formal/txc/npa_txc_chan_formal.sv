// Formal harness of one transmit element with free loads, fires, aborts, memory access and read data.
module npa_txc_chan_formal
  import npa_txc_pkg::*;
#(
    parameter int unsigned DAC_W      = 8,
    parameter int unsigned WAVE_DEPTH = 256,

    localparam int unsigned WaveRowW = $clog2(WAVE_DEPTH / 4)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   next_we_i,
    input txc_load_t              next_i,
    input logic                   fire_i,
    input logic      [TxcEnW-1:0] en_lead_i,
    input logic      [TxcEnW-1:0] en_tail_i,
    input logic                   abort_i,
    input logic                   wave_req_i,
    input logic                   wave_we_i,
    input logic      [WaveRowW-1:0] wave_row_i,
    input logic      [4*DAC_W-1:0] wave_wdata_i
);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // ELEMENT
  /* verilator lint_off PINCONNECTEMPTY */
  npa_txc_chan #(
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH)
  ) u_chan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .next_we_i   (next_we_i),
      .next_i      (next_i),
      .fire_i      (fire_i),
      .en_lead_i   (en_lead_i),
      .en_tail_i   (en_tail_i),
      .abort_i     (abort_i),
      .busy_o      (),
      .clip_o      (),
      .tx_data_o   (),
      .tx_en_o     (),
      .wave_req_i  (wave_req_i),
      .wave_we_i   (wave_we_i),
      .wave_row_i  (wave_row_i),
      .wave_wdata_i(wave_wdata_i),
      .wave_rdata_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
