// Error bits, interrupt causes and event counters of the coded transmit beamformer.
`include "npa_assert.svh"

module npa_txc_regs_events
  import npa_txc_pkg::*;
#(
    localparam int unsigned Counters = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // EVENT PULSES
    input logic ev_strobe_err_i,
    input logic ev_wdog_i,
    input logic ev_wave_err_i,
    input logic ev_bank_i,
    input logic ev_clip_i,
    input logic ev_arm_refused_i,
    input logic ev_shot_i,
    input logic ev_overrun_i,
    input logic ev_sweep_end_i,
    input logic ev_abort_end_i,
    input logic commit_apply_i,
    input logic commit_refuse_i,
    input logic swap_apply_i,
    input logic swap_refuse_i,

    // CLEARING WRITES
    input logic [TxcErrBits-1:0] err_clear_i,
    input logic [TxcIrqBits-1:0] irq_clear_i,
    input logic [  Counters-1:0] count_clear_i,

    output logic [TxcErrBits-1:0]       err_o,
    output logic [TxcIrqBits-1:0]       irq_o,
    output logic [  Counters-1:0][31:0] count_o
);

  // ERRORS AND INTERRUPT CAUSES
  // A clearing write and an event in the same cycle leave the bit set.
  logic [TxcErrBits-1:0] err_q;
  logic [TxcErrBits-1:0] err_set;
  logic [TxcIrqBits-1:0] irq_q;
  logic [TxcIrqBits-1:0] irq_set;

  always_comb begin
    err_set                      = '0;
    err_set[TxcErrStrobe]        = ev_strobe_err_i;
    err_set[TxcErrWdog]          = ev_wdog_i;
    err_set[TxcErrWave]          = ev_wave_err_i;
    err_set[TxcErrCommitRefused] = commit_refuse_i;
    err_set[TxcErrSwapRefused]   = swap_refuse_i;
    err_set[TxcErrBank]          = ev_bank_i;
    err_set[TxcErrClip]          = ev_clip_i;
    err_set[TxcErrArmRefused]    = ev_arm_refused_i;

    irq_set                      = '0;
    irq_set[TxcIrqSweepEnd]      = ev_sweep_end_i;
    irq_set[TxcIrqError]         = |(err_set & ~err_q);
    irq_set[TxcIrqOverrun]       = ev_overrun_i;
    irq_set[TxcIrqCommit]        = commit_apply_i || commit_refuse_i;
    irq_set[TxcIrqSwap]          = swap_apply_i || swap_refuse_i;
    irq_set[TxcIrqAbortEnd]      = ev_abort_end_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      irq_q <= '0;
    end else begin
      err_q <= (err_q & ~err_clear_i) | err_set;
      irq_q <= (irq_q & ~irq_clear_i) | irq_set;
    end
  end

  // COUNTERS
  // Saturating. A clearing write restarts a counter at the events of its own cycle.
  logic [Counters-1:0][31:0] count_q;
  logic [Counters-1:0]       count_event;

  assign count_event = {ev_clip_i, ev_bank_i, ev_sweep_end_i, ev_overrun_i, ev_shot_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Counters; index++) begin
        if (count_clear_i[index]) begin
          count_q[index] <= 32'(count_event[index]);
        end else if (count_event[index] && count_q[index] != '1) begin
          count_q[index] <= count_q[index] + 32'd1;
        end
      end
    end
  end

  assign err_o   = err_q;
  assign irq_o   = irq_q;
  assign count_o = count_q;

  // ASSERTIONS
  `NPA_ASSERT(error_raises_irq_a, |(err_set & ~err_q) |=> irq_q[TxcIrqError])
  `NPA_ASSERT(event_beats_clear_a, |(err_set & err_clear_i) |=> |(err_q & $past(err_set)))
  `NPA_ASSERT(commit_once_a, !(commit_apply_i && commit_refuse_i))
  `NPA_ASSERT(swap_once_a, !(swap_apply_i && swap_refuse_i))
  `NPA_ASSERT_KNOWN(events_known_a, {err_q, irq_q})
  `NPA_COVER(clear_meets_event_c, |(err_clear_i & err_set))

endmodule
