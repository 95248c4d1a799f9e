// Abort bound of one transmit element: silent from the cycle after its abort to its next fire.
`include "npa_assert.svh"

module npa_txc_chan_check #(
    parameter int unsigned DAC_W = 12
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             abort_i,
    input logic             start,      // fire without abort
    input logic             tx_en_o,
    input logic [DAC_W-1:0] tx_data_o
);

  logic quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
    end else if (abort_i) begin
      quiet_q <= 1'b1;
    end else if (start) begin
      quiet_q <= 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      chan_abort_quiet : assert (!quiet_q || (!tx_en_o && tx_data_o == '0));
`ifdef NPA_FORMAL_REACH
      chan_reach : assert (!(tx_en_o && tx_data_o != '0));
`endif
    end
  end
`else
  `NPA_ASSERT(chan_abort_quiet, quiet_q |-> !tx_en_o && tx_data_o == '0)
`endif

endmodule
