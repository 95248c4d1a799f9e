// Reset synchronizer that asserts asynchronously and releases on the clock.
`include "npa_assert.svh"

module npa_reset_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  // ASSERTIONS
  `NPA_ASSERT(a_release_late, $rose(rst_no) |-> $past(rst_ni, 2), clk_i, 1'b1)
  `NPA_ASSERT(a_follow_reset, !rst_ni |-> !rst_no, clk_i, 1'b1)

endmodule
