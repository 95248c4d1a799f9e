// Descriptor queue checker at the ports of the gate unit.
`include "npa_assert.svh"

module npa_gate_queue_check
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM   = 4,
    parameter int unsigned POP_LAG = 2   // cycles from an item at the input to the freed entry
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      desc_valid_i,
    input logic      env_valid_i,
    input slot_tag_t env_tag_i
);

  localparam logic [BeamW-1:0] LastBeam = BeamW'(NBEAM - 1);

  // POP EVENTS
  // The end item of the last beam and the abort marker pop the queue. A sweep-end marker
  // has no descriptor and pops nothing.
  logic               pop;
  logic [POP_LAG-1:0] pop_q;
  logic [        1:0] held_q;
  logic [        1:0] freed_q;

  assign pop = env_valid_i && (env_tag_i.kind == SlotAbort ||
               (env_tag_i.kind == SlotData && env_tag_i.last && !env_tag_i.first &&
                env_tag_i.beam == LastBeam));

  // held_q counts pops as they arrive, freed_q once their entry is free again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q   <= '0;
      held_q  <= '0;
      freed_q <= '0;
    end else begin
      pop_q   <= {pop_q[POP_LAG-2:0], pop};
      held_q  <= held_q + 2'(desc_valid_i) - 2'(pop);
      freed_q <= freed_q + 2'(desc_valid_i) - 2'(pop_q[POP_LAG-1]);
    end
  end

  // PROPERTIES
  logic queue_ok_overflow;
  logic queue_ok_underflow;

  assign queue_ok_overflow  = !desc_valid_i || freed_q != 2'd2;
  assign queue_ok_underflow = !pop || held_q != '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      gate_queue_no_overflow : assert (queue_ok_overflow);
      gate_queue_no_underflow : assert (queue_ok_underflow);
    end
  end
`else
  `NPA_ASSERT(gate_queue_no_overflow, queue_ok_overflow)
  `NPA_ASSERT(gate_queue_no_underflow, queue_ok_underflow)
`endif

endmodule
