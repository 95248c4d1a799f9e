// Record starts at the input of the TCG stage after a reset and after a settings commit.
`include "npa_assert.svh"

module npa_tcg_frame_check
  import npa_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      commit_i,  // active settings replaced at this edge
    input logic      valid_i,
    input slot_tag_t tag_i
);

  // SLOTS
  logic data_slot;
  logic start_slot;

  assign data_slot  = valid_i && tag_i.kind == SlotData;
  assign start_slot = data_slot && tag_i.first;

  // RECORD START DUE
  // A commit in the cycle of a data slot counts as ahead of that slot, because the TCG
  // stage reads the new table from the next cycle on, so that slot must open its record.
  logic reset_due_q;
  logic commit_due_q;
  logic commit_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_due_q  <= 1'b1;
      commit_due_q <= 1'b0;
    end else begin
      if (start_slot) begin
        reset_due_q  <= 1'b0;
        commit_due_q <= 1'b0;
      end else if (commit_i) begin
        commit_due_q <= 1'b1;
      end
    end
  end

  assign commit_due = commit_due_q || commit_i;

  // PROPERTIES
  logic commit_slot;

  assign commit_slot = commit_due_q && data_slot;

`ifdef FORMAL
  logic reset_ok;
  logic commit_ok;
  logic started_q;  // a record has started since the reset

  assign reset_ok  = !(reset_due_q && data_slot) || tag_i.first;
  assign commit_ok = !(commit_due && data_slot) || tag_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_slot) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef NPA_FORMAL_REACH
      tcg_commit_reach : assert (!(commit_slot && started_q));
`else
      tcg_first_after_reset : assert (reset_ok);
      tcg_first_after_commit : assert (commit_ok);
`endif
    end
  end
`else
  `NPA_ASSERT(tcg_first_after_reset, reset_due_q && data_slot |-> tag_i.first)
  `NPA_ASSERT(tcg_first_after_commit, commit_due && data_slot |-> tag_i.first)
  `NPA_COVER(tcg_commit_slot_c, commit_slot)
`endif

endmodule
