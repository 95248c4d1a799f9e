// Shot and frame sequencer of the TFM engine: triggers, setup, fire, capture and processing.
`include "npa_assert.svh"

module npa_tfm_seq
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic adc_strobe_i,
    input logic trig_i,

    // SETTINGS
    input cfg_t        cfg_i,
    input logic        trig_ext_i,
    input logic        continuous_i,
    input logic        trig_out_en_i,
    input logic [31:0] wdog_i,

    // COMMANDS
    input  logic arm_i,
    input  logic disarm_i,
    input  logic abort_i,
    input  logic commit_pending_i,
    output logic commit_ok_o,

    // PULSERS AND TRIGGER OUT
    output logic [NCH-1:0] fire_o,
    output logic           trig_o,

    // CAPTURE
    output logic cap_start_o,
    output logic cap_first_o,
    output logic cap_abort_o,
    input  logic cap_done_i,

    // PROCESSING
    output shot_t shot_o,
    output logic  proc_start_o,
    output logic  proc_abort_o,
    output logic  frame_abort_o,
    input  logic  accum_done_i,
    input  logic  out_done_i,

    // EVENTS
    output logic ev_strobe_err_o,
    output logic ev_wdog_o,
    output logic ev_arm_refused_o,
    output logic ev_overrun_o,
    output logic ev_shot_o,
    output logic ev_abort_end_o,

    // STATUS
    output logic                armed_o,
    output phase_e              phase_o,
    output logic                in_frame_o,
    output logic   [CountW-1:0] tx_index_o
);

  localparam int unsigned SetupW = $clog2(TSetup + 2);
  localparam logic [SetupW-1:0] SetupDone = SetupW'(TSetup + 1);
  localparam int unsigned SpacingW = $clog2(CLK_PER_SAMPLE + 1);
  localparam logic [SpacingW-1:0] Spacing = SpacingW'(CLK_PER_SAMPLE);
  localparam int unsigned TrigOutW = $clog2(TrigOutCycles + 1);

  // EXTERNAL TRIGGER
  // Two synchronizer flops, the edge detect and one more flop put the trigger in c + 3.
  logic trig_sync;
  logic trig_prev_q;
  logic ext_trigger_q;

  npa_sync u_trig_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trig_i),
      .q_o   (trig_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_prev_q   <= 1'b0;
      ext_trigger_q <= 1'b0;
    end else begin
      trig_prev_q   <= trig_sync;
      ext_trigger_q <= trig_sync && !trig_prev_q;
    end
  end

  // STROBE SPACING
  logic [SpacingW-1:0] since_strobe_q;
  logic                strobe_err;

  assign strobe_err = adc_strobe_i && since_strobe_q < Spacing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_strobe_q <= Spacing;
    end else if (adc_strobe_i) begin
      since_strobe_q <= SpacingW'(1);
    end else if (since_strobe_q < Spacing) begin
      since_strobe_q <= since_strobe_q + SpacingW'(1);
    end
  end

  // STATE
  phase_e              phase_q;
  logic                armed_q;
  logic                last_frame_q;  // disarm after the frame in progress
  logic                in_frame_q;
  logic                arm_hold_q;
  logic   [CountW-1:0] tx_index_q;
  logic   [CountW-1:0] tx_offset_q;  // tx_index * stride
  logic   [SetupW-1:0] setup_count_q;
  logic   [      31:0] wdog_left_q;
  logic   [      31:0] timer_left_q;
  shot_t               shot_q;

  // COMMANDS
  // An arm waits while a commit is pending, so it sees the committed list.
  logic                arm_now;
  logic                arm_refused;
  logic                wdog_fire;
  logic                stop_now;
  logic                command_cycle;

  assign arm_now = (arm_i || arm_hold_q) && !commit_pending_i && !disarm_i && !abort_i;
  assign arm_refused = arm_now && cfg_i.tx_count == '0;

  assign wdog_fire = (phase_q == PhaseSetup || (phase_q == PhaseCapture && !cap_done_i)) &&
      wdog_i != '0 && !adc_strobe_i && wdog_left_q == 32'd1;
  assign stop_now = abort_i || wdog_fire;
  assign command_cycle = arm_now || disarm_i || stop_now;

  // TRIGGERS
  logic timer_hit;
  logic trigger;
  logic shot_busy;
  logic accept;
  logic overrun;

  assign timer_hit = armed_q && cfg_i.shot_period != '0 && timer_left_q <= 32'd1;
  assign trigger = trig_ext_i ? ext_trigger_q : timer_hit;
  assign shot_busy = phase_q != PhaseIdle;
  assign accept = trigger && armed_q && !shot_busy && !command_cycle;
  assign overrun = trigger && armed_q && shot_busy && !command_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_left_q <= '0;
    end else if (arm_now || timer_hit) begin
      timer_left_q <= cfg_i.shot_period;
    end else if (armed_q && timer_left_q > 32'd1) begin
      timer_left_q <= timer_left_q - 32'd1;
    end
  end

  // SHOT PHASES
  logic fire_now;
  logic empty_frame;
  logic shot_end;
  logic frame_end;

  assign fire_now = phase_q == PhaseSetup && setup_count_q == SetupDone && adc_strobe_i &&
      !stop_now;
  // A frame whose committed list is empty is refused in its first setup cycle.
  assign empty_frame = phase_q == PhaseSetup && tx_index_q == '0 && cfg_i.tx_count == '0;
  assign shot_end = phase_q == PhaseProcess && !stop_now && (shot_q.last ? out_done_i :
                                                                           accum_done_i);
  assign frame_end = shot_end && shot_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PhaseIdle;
      armed_q       <= 1'b0;
      last_frame_q  <= 1'b0;
      in_frame_q    <= 1'b0;
      arm_hold_q    <= 1'b0;
      tx_index_q    <= '0;
      tx_offset_q   <= '0;
      setup_count_q <= '0;
    end else begin
      arm_hold_q <= (arm_i || arm_hold_q) && commit_pending_i && !disarm_i && !abort_i;

      if (stop_now) begin
        phase_q      <= PhaseIdle;
        armed_q      <= 1'b0;
        last_frame_q <= 1'b0;
        in_frame_q   <= 1'b0;
        tx_index_q   <= '0;
        tx_offset_q  <= '0;
      end else begin
        // Arm and disarm
        if (arm_now && !arm_refused) begin
          armed_q      <= 1'b1;
          last_frame_q <= 1'b0;
        end
        if (disarm_i) begin
          if (in_frame_q) begin
            last_frame_q <= 1'b1;
          end else begin
            armed_q <= 1'b0;
          end
        end

        // Shot
        case (phase_q)
          PhaseIdle: begin
            if (accept) begin
              phase_q       <= PhaseSetup;
              in_frame_q    <= 1'b1;
              setup_count_q <= SetupW'(1);
            end
          end

          PhaseSetup: begin
            if (empty_frame) begin
              phase_q    <= PhaseIdle;
              in_frame_q <= 1'b0;
              armed_q    <= 1'b0;
            end else if (fire_now) begin
              phase_q <= PhaseCapture;
            end else if (setup_count_q != SetupDone) begin
              setup_count_q <= setup_count_q + SetupW'(1);
            end
          end

          PhaseCapture: begin
            if (cap_done_i) begin
              phase_q <= PhaseProcess;
            end
          end

          PhaseProcess: begin
            if (shot_end) begin
              phase_q <= PhaseIdle;
              if (frame_end) begin
                in_frame_q   <= 1'b0;
                tx_index_q   <= '0;
                tx_offset_q  <= '0;
                last_frame_q <= 1'b0;
                if (!continuous_i || last_frame_q || disarm_i) begin
                  armed_q <= 1'b0;
                end
              end else begin
                tx_index_q  <= tx_index_q + CountW'(1);
                tx_offset_q <= tx_offset_q + cfg_i.tx_stride;
              end
            end
          end

          default: phase_q <= PhaseIdle;
        endcase
      end
    end
  end

  // SHOT DESCRIPTOR
  // Formed in setup, when the settings of the frame are active.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shot_q <= '0;
    end else if (phase_q == PhaseSetup) begin
      shot_q.element <= cfg_i.tx_first + tx_offset_q[ElemW-1:0];
      shot_q.first   <= tx_index_q == '0;
      shot_q.last    <= tx_index_q == cfg_i.tx_count - CountW'(1);
    end
  end

  // WATCHDOG
  // Reloaded at the accepted trigger and at every strobe, it fires when it runs out
  // before capture ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_left_q <= '0;
    end else if (accept || adc_strobe_i) begin
      wdog_left_q <= wdog_i;
    end else if (wdog_left_q > 32'd1) begin
      wdog_left_q <= wdog_left_q - 32'd1;
    end
  end

  // FIRE AND TRIGGER OUT
  logic                fire_pending_q;
  logic [     NCH-1:0] fire_q;
  logic [         7:0] fire_left_q;
  logic                trig_out_q;
  logic [TrigOutW-1:0] trig_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_pending_q <= 1'b0;
      fire_q         <= '0;
      fire_left_q    <= '0;
      trig_out_q     <= 1'b0;
      trig_left_q    <= '0;
    end else if (stop_now) begin
      fire_pending_q <= 1'b0;
      fire_q         <= '0;
      fire_left_q    <= '0;
      trig_out_q     <= 1'b0;
      trig_left_q    <= '0;
    end else begin
      fire_pending_q <= fire_now;

      if (fire_pending_q) begin
        for (int unsigned lane = 0; lane < NCH; lane++) begin
          fire_q[lane] <= shot_q.element == ElemW'(lane);
        end
        fire_left_q <= cfg_i.fire_width;
      end else if (fire_left_q > 8'd1) begin
        fire_left_q <= fire_left_q - 8'd1;
      end else begin
        fire_q      <= '0;
        fire_left_q <= '0;
      end

      if (fire_pending_q) begin
        trig_out_q  <= trig_out_en_i;
        trig_left_q <= TrigOutW'(TrigOutCycles);
      end else if (trig_left_q > TrigOutW'(1)) begin
        trig_left_q <= trig_left_q - TrigOutW'(1);
      end else begin
        trig_out_q  <= 1'b0;
        trig_left_q <= '0;
      end
    end
  end

  // PULSES TO THE UNITS
  logic proc_start_q;
  logic abort_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc_start_q  <= 1'b0;
      abort_units_q <= 1'b0;
    end else begin
      proc_start_q  <= phase_q == PhaseCapture && cap_done_i && !stop_now;
      abort_units_q <= stop_now && in_frame_q;
    end
  end

  // Settings of the other units
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.start, cfg_i.length, cfg_i.t0, cfg_i.nx, cfg_i.nz, cfg_i.pitch_m,
                        cfg_i.x_off, cfg_i.z0, cfg_i.dx, cfg_i.dz, cfg_i.aperture,
                        cfg_i.out_shift, cfg_i.dc_shift};

  // OUTPUTS
  assign commit_ok_o = !in_frame_q;
  assign fire_o = fire_q;
  assign trig_o = trig_out_q;
  assign cap_start_o = fire_now;
  assign cap_first_o = fire_now && shot_q.first;
  assign cap_abort_o = abort_units_q;
  assign shot_o = shot_q;
  assign proc_start_o = proc_start_q;
  assign proc_abort_o = abort_units_q;
  assign frame_abort_o = abort_units_q;
  assign ev_strobe_err_o = strobe_err;
  assign ev_wdog_o = wdog_fire;
  assign ev_arm_refused_o = (arm_refused && !stop_now) || (empty_frame && !stop_now);
  assign ev_overrun_o = overrun;
  assign ev_shot_o = fire_now;
  assign ev_abort_end_o = abort_i;
  assign armed_o = armed_q;
  assign phase_o = phase_q;
  assign in_frame_o = in_frame_q;
  assign tx_index_o = tx_index_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_nch_param, NCH >= 16 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(a_cps_param, CLK_PER_SAMPLE >= 2 && CLK_PER_SAMPLE <= 8)
  `NPA_ASSERT(one_element_fires_a, $onehot0(fire_o))
  `NPA_ASSERT(shot_needs_frame_a, phase_q != PhaseIdle |-> in_frame_q)
  `NPA_ASSERT(no_accept_when_busy_a, accept |-> phase_q == PhaseIdle && armed_q)
  `NPA_ASSERT(fire_after_setup_a, cap_start_o |-> setup_count_q == SetupDone)
  `NPA_ASSERT(element_in_range_a, phase_q == PhaseCapture |-> 32'(shot_q.element) < NCH)
  `NPA_ASSERT(proc_after_capture_a, proc_start_o |-> phase_q == PhaseProcess)
  `NPA_ASSERT(one_unit_event_a, $onehot0({accept, overrun}))
  `NPA_ASSERT_KNOWN(fire_known_a, fire_o)
  `NPA_ASSERT_KNOWN(pulses_known_a, {cap_start_o, cap_abort_o, proc_start_o, proc_abort_o,
                                     frame_abort_o, trig_o})
  `NPA_ASSERT_KNOWN(status_known_a, {armed_o, phase_o, in_frame_o, tx_index_o})
  `NPA_COVER(overrun_c, overrun)
  `NPA_COVER(wdog_in_setup_c, wdog_fire && phase_q == PhaseSetup)
  `NPA_COVER(wdog_in_capture_c, wdog_fire && phase_q == PhaseCapture)
  `NPA_COVER(abort_in_process_c, abort_i && phase_q == PhaseProcess)
  `NPA_COVER(arm_held_c, arm_hold_q && !commit_pending_i)

endmodule
