// Error bits, interrupt causes, sticky overrange bits and event counters of the TFM engine.
`include "npa_assert.svh"

module npa_tfm_regs_events
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH = 64,

    localparam int unsigned OvrWords = 4,
    localparam int unsigned Counters = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           adc_strobe_i,
    input logic [NCH-1:0] adc_ovr_i,

    // EVENT PULSES
    input logic ev_strobe_err_i,
    input logic ev_wdog_i,
    input logic ev_arm_refused_i,
    input logic ev_overrun_i,
    input logic ev_shot_i,
    input logic ev_frame_end_i,
    input logic ev_drop_i,
    input logic ev_abort_end_i,
    input logic commit_apply_i,
    input logic commit_refuse_i,

    // CLEARING WRITES
    input logic [    ErrBits-1:0] err_clear_i,
    input logic [    IrqBits-1:0] irq_clear_i,
    input logic [OvrWords*32-1:0] ovr_clear_i,
    input logic [   Counters-1:0] count_clear_i,

    output logic [    ErrBits-1:0]       err_o,
    output logic [    IrqBits-1:0]       irq_o,
    output logic [OvrWords*32-1:0]       ovr_o,
    output logic [   Counters-1:0][31:0] count_o
);

  // ERRORS AND INTERRUPT CAUSES
  // A clearing write and an event in the same cycle leave the bit set.
  logic [ErrBits-1:0] err_q;
  logic [ErrBits-1:0] err_set;
  logic [IrqBits-1:0] irq_q;
  logic [IrqBits-1:0] irq_set;

  always_comb begin
    err_set                   = '0;
    err_set[ErrStrobe]        = ev_strobe_err_i;
    err_set[ErrOverrange]     = adc_strobe_i && |adc_ovr_i;
    err_set[ErrWdog]          = ev_wdog_i;
    err_set[ErrCommitRefused] = commit_refuse_i;
    err_set[ErrArmRefused]    = ev_arm_refused_i;

    irq_set                   = '0;
    irq_set[IrqFrameEnd]      = ev_frame_end_i;
    irq_set[IrqError]         = |(err_set & ~err_q);
    irq_set[IrqOverrun]       = ev_overrun_i;
    irq_set[IrqDrop]          = ev_drop_i;
    irq_set[IrqCommit]        = commit_apply_i || commit_refuse_i;
    irq_set[IrqAbortEnd]      = ev_abort_end_i;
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

  // STICKY OVERRANGE
  logic [OvrWords*32-1:0] ovr_q;
  logic [OvrWords*32-1:0] ovr_set;

  always_comb begin
    ovr_set          = '0;
    ovr_set[NCH-1:0] = adc_strobe_i ? adc_ovr_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_q <= '0;
    end else begin
      ovr_q <= (ovr_q & ~ovr_clear_i) | ovr_set;
    end
  end

  // COUNTERS
  // Saturating. A clearing write restarts a counter at the events of its own cycle.
  logic [Counters-1:0][31:0] count_q;
  logic [Counters-1:0]       count_event;

  assign count_event = {ev_drop_i, ev_overrun_i, ev_shot_i, ev_frame_end_i};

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
  assign ovr_o   = ovr_q;
  assign count_o = count_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_nch_param, NCH <= OvrWords * 32)
  `NPA_ASSERT(error_raises_irq_a, |(err_set & ~err_q) |=> irq_q[IrqError])
  `NPA_ASSERT(event_beats_clear_a, |(err_set & err_clear_i) |=> |(err_q & $past(err_set)))
  if (NCH < OvrWords * 32) begin : g_absent_channels
    `NPA_ASSERT(no_absent_channel_a, ovr_q[OvrWords*32-1:NCH] == '0)
  end
  `NPA_ASSERT_KNOWN(events_known_a, {err_q, irq_q})
  `NPA_COVER(clear_meets_event_c, |(err_clear_i & err_set))

endmodule
