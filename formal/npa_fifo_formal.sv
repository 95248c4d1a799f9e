// Formal harness of the FIFO with free traffic, flushes and a free choice of the marked word.
module npa_fifo_formal #(
    parameter int unsigned WIDTH   = 4,
    parameter int unsigned DEPTH   = 4,
    parameter bit          USE_RAM = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic              in_ready;
  logic              out_valid;
  logic [ WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  npa_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .USE_RAM(USE_RAM)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  npa_fifo_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count),
      .mark_i     (mark_i)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

endmodule
