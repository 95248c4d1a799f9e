// Descriptor queue checker of the gate unit, with one marked shot followed to its results.
`include "npa_assert.svh"

module npa_gate_queue_check
  import npa_pkg::*;
  import npa_gate_pkg::*;
#(
    parameter int unsigned NBEAM   = 4,
    parameter int unsigned POP_LAG = 2   // cycles from an item at the input to the freed entry
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     desc_valid_i,
    input rec_desc_t                desc_i,
    input logic                     env_valid_i,
    input slot_tag_t                env_tag_i,
    input logic                     queue_ready_i,  // the queue takes a push
    input logic                     queue_pop_i,    // the queue drops its head
    input gate_result_t [NBEAM-1:0] res_i,          // result buffers, loaded when a record closes
    input logic                     mark_i          // follow the descriptor pushed in this cycle
);

  localparam logic [BeamW-1:0] LastBeam = BeamW'(NBEAM - 1);
  localparam int unsigned ResLag = 2;  // cycles from a closing item to its loaded result

  // ITEM EVENTS
  // The end item of the last beam and the abort marker pop the queue. A sweep-end marker
  // has no descriptor and pops nothing.
  logic in_data;
  logic in_start;
  logic in_end;
  logic in_abort;
  logic in_sweep_end;
  logic pop;

  assign in_data      = env_valid_i && env_tag_i.kind == SlotData;
  assign in_start     = in_data && env_tag_i.first;
  assign in_end       = in_data && env_tag_i.last && !env_tag_i.first;
  assign in_abort     = env_valid_i && env_tag_i.kind == SlotAbort;
  assign in_sweep_end = env_valid_i && env_tag_i.kind == SlotSweepEnd;
  assign pop          = in_abort || (in_end && env_tag_i.beam == LastBeam);

  // HELD DESCRIPTORS
  // held_q counts pops as their items arrive, freed_q once their entry is free again.
  logic [POP_LAG-1:0] pop_q;
  logic [        1:0] held_q;
  logic [        1:0] freed_q;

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

  // OPEN RECORDS
  logic [NBEAM-1:0] open_q;
  logic [NBEAM-1:0] close_now;

  for (genvar b = 0; b < NBEAM; b++) begin : g_open
    logic beam_match;

    assign beam_match   = env_tag_i.beam == BeamW'(b);
    assign close_now[b] = open_q[b] && (in_abort || (in_end && beam_match));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[b] <= 1'b0;
      end else if (in_start && beam_match) begin
        open_q[b] <= 1'b1;
      end else if (close_now[b]) begin
        open_q[b] <= 1'b0;
      end
    end
  end

  // MARKED SHOT
  // The marked descriptor has m_ahead_q older ones before it. Its shot is the current one at
  // the input once they have all been popped, and it ends with its own pop item. The result
  // of every record it closes is compared ResLag cycles later.
  logic                        m_track_q;
  logic [       1:0]           m_ahead_q;
  logic [ NBEAM-1:0][LawW-1:0] m_law_q;
  logic [      15:0]           m_entry_q;
  logic                        m_done_q;
  logic                        m_current;
  logic [ NBEAM-1:0]           chk_q       [ResLag];
  logic [ResLag-1:0]           chk_abort_q;
  logic                        m_free;

  assign m_current = m_track_q && m_ahead_q == '0 && !m_done_q;
  assign m_free    = !m_track_q || (m_done_q && chk_q[0] == '0 && chk_q[ResLag-1] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_track_q   <= 1'b0;
      m_ahead_q   <= '0;
      m_law_q     <= '0;
      m_entry_q   <= '0;
      m_done_q    <= 1'b0;
      chk_q       <= '{default: '0};
      chk_abort_q <= '0;
    end else begin
      if (m_free && desc_valid_i && mark_i) begin
        m_track_q <= 1'b1;
        m_ahead_q <= held_q - 2'(pop);
        m_done_q  <= 1'b0;
        for (int b = 0; b < NBEAM; b++) begin
          m_law_q[b] <= desc_i.law[b];
        end
        m_entry_q <= desc_i.entry;
      end else if (m_track_q) begin
        if (m_ahead_q != '0 && pop) begin
          m_ahead_q <= m_ahead_q - 1'b1;
        end
        if (m_current && pop) begin
          m_done_q <= 1'b1;
        end
      end

      chk_q[0]       <= m_current ? close_now : '0;
      chk_abort_q[0] <= in_abort;
      for (int s = 1; s < ResLag; s++) begin
        chk_q[s]       <= chk_q[s-1];
        chk_abort_q[s] <= chk_abort_q[s-1];
      end
    end
  end

  // PROPERTY TERMS
  logic [NBEAM-1:0] res_order;
  logic [NBEAM-1:0] res_abort;

  for (genvar b = 0; b < NBEAM; b++) begin : g_res
    assign res_order[b] = !chk_q[ResLag-1][b] ||
                          (res_i[b].law == m_law_q[b] && res_i[b].entry == m_entry_q);
    assign res_abort[b] = !chk_q[ResLag-1][b] || res_i[b].aborted == chk_abort_q[ResLag-1];
  end

  // Queue contract at the ports: a push never finds two entries taken, a pop item and every
  // record item come only while a descriptor is held, and a sweep-end marker comes between
  // records.
  logic queue_ok_overflow;
  logic queue_ok_underflow;
  logic queue_ok_owner;
  logic queue_ok_marker;

  assign queue_ok_overflow  = !desc_valid_i || freed_q != 2'd2;
  assign queue_ok_underflow = !pop || held_q != '0;
  assign queue_ok_owner     = !in_data || held_q != '0;
  assign queue_ok_marker    = !in_sweep_end || open_q == '0;

  // The queue itself: it takes every push, pops exactly once for each pop item and never
  // otherwise, and the results of the marked shot carry its descriptor.
  logic queue_ok_accept;
  logic queue_ok_pop;
  logic queue_ok_order;
  logic queue_ok_abort;

  assign queue_ok_accept = !desc_valid_i || queue_ready_i;
  assign queue_ok_pop    = queue_pop_i == pop_q[0];
  assign queue_ok_order  = &res_order;
  assign queue_ok_abort  = &res_abort;

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef NPA_FORMAL_REACH
      gate_queue_reach : assert (!(chk_q[ResLag-1][NBEAM-1] && !chk_abort_q[ResLag-1]));
`elsif NPA_FORMAL_REACH_ABORT
      gate_queue_reach_abort : assert (!(chk_q[ResLag-1] != '0 && chk_abort_q[ResLag-1]));
`else
      gate_queue_no_overflow : assert (queue_ok_overflow);
      gate_queue_no_underflow : assert (queue_ok_underflow);
      gate_queue_owner : assert (queue_ok_owner);
      gate_queue_marker : assert (queue_ok_marker);
      gate_queue_accept : assert (queue_ok_accept);
      gate_queue_pop_once : assert (queue_ok_pop);
      gate_queue_order : assert (queue_ok_order);
      gate_queue_abort : assert (queue_ok_abort);
`endif
    end
  end
`else
  `NPA_ASSERT(gate_queue_no_overflow, queue_ok_overflow)
  `NPA_ASSERT(gate_queue_no_underflow, queue_ok_underflow)
  `NPA_ASSERT(gate_queue_owner, queue_ok_owner)
  `NPA_ASSERT(gate_queue_marker, queue_ok_marker)
  `NPA_ASSERT(gate_queue_accept, queue_ok_accept)
  `NPA_ASSERT(gate_queue_pop_once, queue_ok_pop)
  `NPA_ASSERT(gate_queue_order, queue_ok_order)
  `NPA_ASSERT(gate_queue_abort, queue_ok_abort)
`endif

endmodule
