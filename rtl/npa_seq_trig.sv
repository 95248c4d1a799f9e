// Trigger sources of the sequencer and the trigger out pulse.
`include "npa_assert.svh"

module npa_seq_trig
  import npa_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TRIGGER SOURCES
    input  logic        trig_i,         // asynchronous pin
    input  logic        trig_ext_en_i,
    input  logic [31:0] prf_period_i,
    input  logic        armed_i,
    input  logic        restart_i,      // arm taking effect, restarts the timer
    output logic        trig_o,         // trigger of the selected source this cycle

    // TRIGGER OUT
    input  logic fire_i,
    input  logic trig_out_en_i,
    output logic trig_out_o
);

  localparam int unsigned TrigCntW = $clog2(TrigOutCycles);

  // EXTERNAL EDGE
  logic trig_sync;
  logic trig_prev_q;
  logic ext_trig_q;

  npa_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_trig_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trig_i),
      .q_o   (trig_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_prev_q <= 1'b0;
      ext_trig_q  <= 1'b0;
    end else begin
      trig_prev_q <= trig_sync;
      ext_trig_q  <= trig_sync && !trig_prev_q;
    end
  end

  // INTERNAL TIMER
  logic [31:0] timer_q;
  logic [31:0] timer_d;
  logic        timer_hit;

  assign timer_hit = armed_i && !trig_ext_en_i && prf_period_i != '0 && timer_q >= prf_period_i;

  always_comb begin
    if (restart_i || !armed_i || prf_period_i == '0) begin
      timer_d = 32'd1;
    end else if (timer_hit) begin
      timer_d = 32'd1;
    end else begin
      timer_d = timer_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= 32'd1;
    end else begin
      timer_q <= timer_d;
    end
  end

  assign trig_o = trig_ext_en_i ? ext_trig_q : timer_hit;

  // TRIGGER OUT
  logic                trig_out_q;
  logic [TrigCntW-1:0] trig_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_out_q <= 1'b0;
      trig_cnt_q <= '0;
    end else if (fire_i && trig_out_en_i) begin
      trig_out_q <= 1'b1;
      trig_cnt_q <= TrigCntW'(TrigOutCycles - 1);
    end else if (trig_out_q) begin
      trig_out_q <= trig_cnt_q != '0;
      trig_cnt_q <= trig_cnt_q - 1'b1;
    end
  end

  assign trig_out_o = trig_out_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(trig_out_cycles_a, TrigOutCycles >= 2)
  `NPA_ASSERT_KNOWN(trig_known_a, trig_o)
  `NPA_ASSERT_KNOWN(trig_out_known_a, trig_out_o)

endmodule
