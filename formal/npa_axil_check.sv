// AXI4-Lite slave checker for request and response pairing, ordering, stability and reset.
`include "npa_assert.svh"

module npa_axil_check
  import npa_pkg::*;
#(
    parameter int unsigned RESP_LAT = 32  // cycles from an accepted request to its response
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             s_axil_awvalid_i,
    input logic             s_axil_awready_o,
    input logic             s_axil_wvalid_i,
    input logic             s_axil_wready_o,
    input logic [      1:0] s_axil_bresp_o,
    input logic             s_axil_bvalid_o,
    input logic             s_axil_bready_i,
    input logic             s_axil_arvalid_i,
    input logic             s_axil_arready_o,
    input logic [AxiDw-1:0] s_axil_rdata_o,
    input logic [      1:0] s_axil_rresp_o,
    input logic             s_axil_rvalid_o,
    input logic             s_axil_rready_i
);

  localparam int unsigned LatW = $clog2(RESP_LAT + 2);
  localparam int unsigned ResetCycles = 2;  // rising edges from rst_ni high to the end of the internal reset

  // HANDSHAKES
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take  = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign b_take  = s_axil_bvalid_o && s_axil_bready_i;
  assign r_take  = s_axil_rvalid_o && s_axil_rready_i;

  // OPEN TRANSACTIONS
  logic       aw_only_q;  // address taken, data not yet
  logic       w_only_q;  // data taken, address not yet
  logic       write_done;
  logic [1:0] writes_q;  // writes taken and not yet answered
  logic [1:0] reads_q;

  assign write_done = (aw_take && (w_take || w_only_q)) || (w_take && aw_only_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_only_q <= 1'b0;
      w_only_q  <= 1'b0;
      writes_q  <= '0;
      reads_q   <= '0;
    end else begin
      aw_only_q <= (aw_only_q || aw_take) && !(w_take || w_only_q);
      w_only_q  <= (w_only_q || w_take) && !(aw_take || aw_only_q);
      if (writes_q != '1) writes_q <= writes_q + 2'(write_done) - 2'(b_take);
      if (reads_q != '1) reads_q <= reads_q + 2'(ar_take) - 2'(r_take);
    end
  end

  // WRITE BEFORE READ
  // Set when a whole write and a read wait together at an idle slave, cleared by the write response.
  logic write_first_q;
  logic both_wait;

  assign both_wait = writes_q == '0 && reads_q == '0
      && (s_axil_awvalid_i || aw_only_q) && (s_axil_wvalid_i || w_only_q) && s_axil_arvalid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
    end else if (s_axil_bvalid_o) begin
      write_first_q <= 1'b0;
    end else if (both_wait) begin
      write_first_q <= 1'b1;
    end
  end

  // RESPONSE LATENCY
  // A read taken with a write waits for that write's response, so its count pauses while a
  // write is open.
  logic write_open;

  assign write_open = writes_q != '0 || aw_only_q || w_only_q;

  logic [LatW-1:0] b_wait_q;
  logic [LatW-1:0] r_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_wait_q <= '0;
      r_wait_q <= '0;
    end else begin
      b_wait_q <= (writes_q != '0 && !s_axil_bvalid_o && b_wait_q != '1) ? b_wait_q + 1'b1 : '0;
      r_wait_q <= (reads_q != '0 && !write_open && !s_axil_rvalid_o && r_wait_q != '1)
          ? r_wait_q + 1'b1 : '0;
    end
  end

  // HELD RESPONSES
  logic             b_held_q;
  logic [      1:0] bresp_q;
  logic             r_held_q;
  logic [      1:0] rresp_q;
  logic [AxiDw-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_held_q <= 1'b0;
      bresp_q  <= '0;
      r_held_q <= 1'b0;
      rresp_q  <= '0;
      rdata_q  <= '0;
    end else begin
      b_held_q <= s_axil_bvalid_o && !s_axil_bready_i;
      bresp_q  <= s_axil_bresp_o;
      r_held_q <= s_axil_rvalid_o && !s_axil_rready_i;
      rresp_q  <= s_axil_rresp_o;
      rdata_q  <= s_axil_rdata_o;
    end
  end

  // RESET AGE
  logic [1:0] age_q;  // rising edges seen with rst_ni high, saturating
  logic       in_reset;
  logic       first_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign in_reset   = !rst_ni || age_q < 2'(ResetCycles);
  assign first_free = rst_ni && age_q == 2'(ResetCycles);

  // PROPERTIES
  logic no_ready;
  logic single;
  logic b_same;
  logic r_same;
  logic read_alone;
  logic write_alone;
  logic write_ready;

  assign no_ready = !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o;
  assign single = writes_q <= 2'd1 && reads_q <= 2'd1 && !(aw_take && aw_only_q || w_take && w_only_q);
  assign b_same = s_axil_bvalid_o && s_axil_bresp_o == bresp_q;
  assign r_same = s_axil_rvalid_o && s_axil_rresp_o == rresp_q && s_axil_rdata_o === rdata_q;
  assign read_alone = s_axil_arvalid_i && !s_axil_awvalid_i && !s_axil_wvalid_i;
  assign write_alone = s_axil_awvalid_i && s_axil_wvalid_i && !s_axil_arvalid_i;
  assign write_ready = s_axil_awready_o && s_axil_wready_o;

`ifdef FORMAL
  always_comb begin
    axil_reset_quiet : assert (!in_reset || no_ready);
    if (rst_ni) begin
      axil_b_requested : assert (!s_axil_bvalid_o || writes_q != '0);
      axil_r_requested : assert (!s_axil_rvalid_o || reads_q != '0);
      axil_single : assert (single);
      axil_write_first : assert (!write_first_q || !s_axil_rvalid_o || s_axil_bvalid_o);
      axil_b_latency : assert (b_wait_q <= LatW'(RESP_LAT));
      axil_r_latency : assert (r_wait_q <= LatW'(RESP_LAT));
      axil_b_stable : assert (!b_held_q || b_same);
      axil_r_stable : assert (!r_held_q || r_same);
      axil_reset_read : assert (!first_free || !read_alone || s_axil_arready_o);
      axil_reset_write : assert (!first_free || !write_alone || write_ready);
    end
  end
`else
  `NPA_ASSERT(axil_reset_quiet, in_reset |-> no_ready, clk_i, 1'b1)
  `NPA_ASSERT(axil_b_requested, s_axil_bvalid_o |-> writes_q != '0)
  `NPA_ASSERT(axil_r_requested, s_axil_rvalid_o |-> reads_q != '0)
  `NPA_ASSERT(axil_single, single)
  `NPA_ASSERT(axil_write_first, write_first_q |-> !s_axil_rvalid_o || s_axil_bvalid_o)
  `NPA_ASSERT(axil_b_latency, b_wait_q <= LatW'(RESP_LAT))
  `NPA_ASSERT(axil_r_latency, r_wait_q <= LatW'(RESP_LAT))
  `NPA_ASSERT(axil_b_stable, b_held_q |-> b_same)
  `NPA_ASSERT(axil_r_stable, r_held_q |-> r_same)
  `NPA_ASSERT(axil_reset_read, first_free && read_alone |-> s_axil_arready_o)
  `NPA_ASSERT(axil_reset_write, first_free && write_alone |-> write_ready)
`endif

endmodule
