// Beam slot issue with its record tags, pipeline markers and the shot overrange flag.
`include "npa_assert.svh"

module npa_seq_slot
  import npa_pkg::*;
#(
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM          = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // SHOT
    input logic                    fire_i,        // fire strobe of the shot, this cycle
    input logic                    win_strobe_i,  // strobe inside the record window
    input logic                    last_seen_i,   // the window's last strobe has passed
    input logic signed [NIdxW-1:0] n_last_i,
    input logic                    abort_i,
    input logic                    abort_mark_i,  // send an abort marker
    input logic                    sweep_mark_i,  // send an end marker
    input logic                    ovr_strobe_i,

    // SLOTS
    output logic      slot_valid_o,
    output slot_tag_t slot_tag_o,
    output logic      last_next_o  // the last slot of the record comes next cycle
);

  localparam int unsigned PendW = 16;
  localparam logic signed [NIdxW-1:0] FirstN = -NIdxW'(roll(CLK_PER_SAMPLE));
  localparam logic [BeamW-1:0] LastBeam = BeamW'(NBEAM - 1);
  localparam logic [BeamW-1:0] BeforeLastBeam = BeamW'(NBEAM > 1 ? NBEAM - 2 : 0);

  logic        [PendW-1:0] pend_q;
  logic        [PendW-1:0] pend_d;
  logic                    slot_valid_q;
  logic                    slot_valid_d;
  slot_tag_t               slot_q;
  slot_tag_t               slot_d;
  logic signed [NIdxW-1:0] n_next_q;
  logic signed [NIdxW-1:0] n_next_d;
  logic                    abort_mark_q;
  logic                    sweep_mark_q;
  logic                    ovr_window_q;
  logic                    ovr_window_d;
  logic                    ovr_acc_q;
  logic                    ovr_acc_d;
  logic                    ovr_now;

  // SLOT ISSUE
  // Each window strobe queues one sample, and a sample is issued as NBEAM slots on
  // consecutive cycles, so a strobe that comes early keeps the record framing.
  logic                    sample_open;
  logic        [PendW-1:0] pend_total;

  assign sample_open = slot_valid_q && slot_q.kind == SlotData && slot_q.beam != LastBeam;
  assign pend_total  = pend_q + PendW'(win_strobe_i);

  always_comb begin
    pend_d       = pend_total;
    slot_valid_d = 1'b0;
    slot_d       = slot_q;
    n_next_d     = n_next_q;

    if (sample_open) begin
      slot_valid_d = 1'b1;
      slot_d.beam  = slot_q.beam + 1'b1;
    end else if (pend_total != '0) begin
      pend_d       = pend_total - 1'b1;
      slot_valid_d = 1'b1;
      slot_d       = '0;
      slot_d.kind  = SlotData;
      slot_d.n     = n_next_q;
      slot_d.first = n_next_q == FirstN;
      slot_d.last  = n_next_q == n_last_i;
      n_next_d     = n_next_q + 1'b1;
    end else if (sweep_mark_q) begin
      slot_valid_d = 1'b1;
      slot_d       = '0;
      slot_d.kind  = SlotSweepEnd;
    end else if (abort_mark_q) begin
      slot_valid_d = 1'b1;
      slot_d       = '0;
      slot_d.kind  = SlotAbort;
    end
    if (fire_i) begin
      n_next_d = FirstN;
    end
  end

  // OVERRANGE
  // The overrange flag covers the strobes from F to the last formed sample. It is collected
  // from the fire cycle to one cycle after the last strobe, so it holds whether the flag comes
  // with the strobe or one cycle later, and the first beam's last slot takes it directly.
  assign ovr_now = ovr_strobe_i && (ovr_window_q || fire_i);

  always_comb begin
    ovr_window_d = ovr_window_q && !last_seen_i;
    ovr_acc_d    = ovr_acc_q || ovr_now;
    if (fire_i) begin
      ovr_window_d = 1'b1;
      ovr_acc_d    = ovr_now;
    end
    if (abort_i) begin
      ovr_window_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= '0;
      slot_valid_q <= 1'b0;
      slot_q       <= '0;
      n_next_q     <= '0;
      abort_mark_q <= 1'b0;
      sweep_mark_q <= 1'b0;
      ovr_window_q <= 1'b0;
      ovr_acc_q    <= 1'b0;
    end else begin
      pend_q <= pend_d;
      slot_valid_q <= slot_valid_d;
      slot_q <= slot_d;
      n_next_q <= n_next_d;
      abort_mark_q <= (abort_mark_q || abort_mark_i) && !(slot_valid_d && slot_d.kind == SlotAbort);
      sweep_mark_q <= (sweep_mark_q || sweep_mark_i) &&
          !(slot_valid_d && slot_d.kind == SlotSweepEnd);
      ovr_window_q <= ovr_window_d;
      ovr_acc_q <= ovr_acc_d;
    end
  end

  assign slot_valid_o = slot_valid_q;
  assign last_next_o  = NBEAM > 1 && slot_valid_q && slot_q.kind == SlotData && slot_q.last &&
      slot_q.beam == BeforeLastBeam;

  always_comb begin
    slot_tag_o     = slot_q;
    slot_tag_o.ovr = slot_q.kind == SlotData && slot_q.last && (ovr_acc_q || ovr_now);
  end

  // ASSERTIONS
  `NPA_ASSERT(slot_beam_a,
              slot_valid_o && slot_tag_o.kind == SlotData |-> 32'(slot_tag_o.beam) < NBEAM)
  `NPA_ASSERT(pend_bound_a, pend_q != '1)
  `NPA_ASSERT_KNOWN(slot_valid_known_a, slot_valid_o)
  `NPA_COVER(abort_marker_c, slot_valid_o && slot_tag_o.kind == SlotAbort)
  `NPA_COVER(sweep_marker_c, slot_valid_o && slot_tag_o.kind == SlotSweepEnd)
  `NPA_COVER(early_strobe_c, pend_q > PendW'(1))

endmodule
