// AXI4-Stream master checker for held beats under backpressure and a quiet reset.
`include "npa_assert.svh"

module npa_axis_check
  import npa_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [AxisDw-1:0] tdata_i,
    input logic [TuserW-1:0] tuser_i,
    input logic              tlast_i,
    input logic              tvalid_i,
    input logic              tready_i
);

  localparam int unsigned ResetCycles = 2;

  // HELD BEAT
  logic              held_q;
  logic [AxisDw-1:0] tdata_q;
  logic [TuserW-1:0] tuser_q;
  logic              tlast_q;
  logic              same_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      tdata_q <= '0;
      tuser_q <= '0;
      tlast_q <= 1'b0;
    end else begin
      held_q  <= tvalid_i && !tready_i;
      tdata_q <= tdata_i;
      tuser_q <= tuser_i;
      tlast_q <= tlast_i;
    end
  end

  assign same_beat = tdata_i === tdata_q && tuser_i === tuser_q && tlast_i === tlast_q;

  // RESET AGE
  logic [1:0] age_q;
  logic       in_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign in_reset = !rst_ni || age_q < 2'(ResetCycles);

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    axis_reset_quiet : assert (!in_reset || !tvalid_i);
    if (rst_ni) begin
      axis_hold : assert (!held_q || (tvalid_i && same_beat));
`ifdef NPA_FORMAL_REACH
      axis_reach : assert (!(tvalid_i && tready_i && tlast_i));
`endif
    end
  end
`else
  // The first edge of a run is not checked. In simulation a reset that is low from time zero
  // gives the flops behind the synchronizer no falling edge, so from a random start state
  // they keep their start values until that edge. In silicon the clear acts on the level.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  `NPA_ASSERT(axis_reset_quiet, in_reset |-> !tvalid_i, clk_i, started_q)
  `NPA_ASSERT(axis_hold, held_q |-> tvalid_i && same_beat)
`endif

endmodule
