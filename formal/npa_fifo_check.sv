// FIFO checker that follows one marked word and the word count through the ports.
`include "npa_assert.svh"

module npa_fifo_check #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned DEPTH    = 4,
    parameter int unsigned FILL_LAT = 0  // cycles a held word may wait for out_valid_o
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       flush_i,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic [          WIDTH-1:0] in_data_i,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [          WIDTH-1:0] out_data_o,
    input logic [$clog2(DEPTH+1)-1:0] count_o,
    input logic                       mark_i        // follow the word pushed in this cycle
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [CountW-1:0] Full = CountW'(DEPTH);

  // WORD COUNT
  // A word offered in a flush cycle is discarded with the rest.
  logic              push;
  logic              pop;
  logic [CountW-1:0] held_q;
  logic [CountW-1:0] wait_q;

  assign push = in_valid_i && in_ready_o && !flush_i;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      wait_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
      wait_q <= '0;
    end else begin
      held_q <= held_q + CountW'(push) - CountW'(pop);
      wait_q <= (held_q != '0 && !out_valid_o && wait_q != '1) ? wait_q + 1'b1 : '0;
    end
  end

  // MARKED WORD
  logic              tracking_q;
  logic [CountW-1:0] ahead_q;
  logic [ WIDTH-1:0] word_q;
  logic              marked_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      word_q     <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop) begin
        tracking_q <= ahead_q != '0;
        ahead_q    <= ahead_q - 1'b1;
      end
    end else if (push && mark_i) begin
      tracking_q <= 1'b1;
      ahead_q    <= held_q - CountW'(pop);
      word_q     <= in_data_i;
    end
  end

  assign marked_out = tracking_q && pop && ahead_q == '0;

  // PROPERTIES
  logic same_word;

  assign same_word = out_data_o === word_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      fifo_order : assert (!marked_out || same_word);
      fifo_no_invent : assert (!out_valid_o || held_q != '0);
      fifo_count : assert (count_o == held_q && held_q <= Full);
      fifo_accept : assert (flush_i || in_ready_o == (held_q != Full));
      fifo_progress : assert (wait_q <= CountW'(FILL_LAT));
      fifo_marked : assert (!tracking_q || ahead_q < held_q);
    end
  end
`else
  `NPA_ASSERT(fifo_order, marked_out |-> same_word)
  `NPA_ASSERT(fifo_no_invent, out_valid_o |-> held_q != '0)
  `NPA_ASSERT(fifo_count, count_o == held_q && held_q <= Full)
  `NPA_ASSERT(fifo_accept, !flush_i |-> in_ready_o == (held_q != Full))
  `NPA_ASSERT(fifo_progress, wait_q <= CountW'(FILL_LAT))
  `NPA_ASSERT(fifo_marked, tracking_q |-> ahead_q < held_q)
`endif

endmodule
