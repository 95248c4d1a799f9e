// Sweep order, entry and trigger accounting of the transmit sequencer.
`include "npa_assert.svh"

module npa_txc_seq_check
  import npa_txc_pkg::*;
#(
    parameter int unsigned NLAW = 256,

    localparam int unsigned EntryW = $clog2(2 * NLAW)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              arm_i,
    input logic              disarm_i,
    input logic              abort_i,
    input logic              boundary_o,
    input logic              tab_re_o,
    input logic [EntryW-1:0] tab_addr_o,
    input logic              fire_o,
    input logic              chan_abort_o,
    input logic              ev_wdog_o,
    input logic              ev_bank_o,
    input logic              ev_overrun_o,
    input logic              armed_q,
    input logic              held_q,
    input logic              trigger,       // timer or external trigger of this cycle
    input logic              accept,        // trigger taken, setup starts
    input logic              command_cycle  // arm, disarm or abort in this cycle
);

  // ENTRY STATE
  // The next entry of the sweep, and whether a fetched entry waits for its fire, abandon or skip.
  logic [EntryW-1:0] next_entry_q;
  logic              entry_open_q;
  logic              consume;

  assign consume = armed_q && (fire_o || ev_wdog_o || ev_bank_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_entry_q <= '0;
      entry_open_q <= 1'b0;
    end else begin
      if (tab_re_o) begin
        next_entry_q <= tab_addr_o + EntryW'(1);
      end
      if (boundary_o) begin
        next_entry_q <= '0;
      end
      // A disarmed block holds no entry, so an entry fetched around a disarm or abort is
      // dropped with its sweep.
      entry_open_q <= armed_q && !disarm_i && !abort_i && (tab_re_o || (entry_open_q && !consume));
    end
  end

  // SHOT AND TRIGGER STATE
  // A shot is open from its accepted trigger to its fire or abandon. A trigger that is
  // neither accepted nor counted must be held in the next cycle.
  logic shot_open_q;
  logic asked;
  logic hold_owed_q;

  assign asked = (trigger || held_q) && armed_q && !command_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shot_open_q <= 1'b0;
      hold_owed_q <= 1'b0;
    end else begin
      if (accept) begin
        shot_open_q <= 1'b1;
      end else if (fire_o || ev_wdog_o || abort_i) begin
        shot_open_q <= 1'b0;
      end
      hold_owed_q <= asked && !accept && !ev_overrun_o;
    end
  end

  // ABORT
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_i;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      seq_entry_order : assert (!tab_re_o || tab_addr_o == next_entry_q);
      seq_entry_once : assert (!consume || entry_open_q);
      seq_entry_kept : assert (!tab_re_o || !entry_open_q);
      seq_sweep_whole : assert (!boundary_o || consume || !entry_open_q);
      seq_shot_once : assert (!(fire_o || ev_wdog_o) || shot_open_q);
      seq_shot_kept : assert (!accept || !shot_open_q);
      seq_trigger_kept : assert (!hold_owed_q || held_q || !armed_q);
      seq_abort_chan : assert (!abort_q || chan_abort_o);
`ifdef NPA_FORMAL_REACH
      seq_reach : assert (!(boundary_o && consume));
`endif
    end
  end
`else
  `NPA_ASSERT(seq_entry_order, tab_re_o |-> tab_addr_o == next_entry_q)
  `NPA_ASSERT(seq_entry_once, consume |-> entry_open_q)
  `NPA_ASSERT(seq_entry_kept, tab_re_o |-> !entry_open_q)
  `NPA_ASSERT(seq_sweep_whole, boundary_o |-> consume || !entry_open_q)
  `NPA_ASSERT(seq_shot_once, fire_o || ev_wdog_o |-> shot_open_q)
  `NPA_ASSERT(seq_shot_kept, accept |-> !shot_open_q)
  `NPA_ASSERT(seq_trigger_kept, hold_owed_q |-> held_q || !armed_q)
  `NPA_ASSERT(seq_abort_chan, abort_q |-> chan_abort_o)
`endif

endmodule
