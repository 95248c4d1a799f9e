// Shot and sweep sequencer of the coded transmit beamformer: triggers, fetch issue, setup, fire and play.
`include "npa_assert.svh"

module npa_txc_seq
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned NLAW           = 256,
    parameter int unsigned CLK_PER_SAMPLE = 4,

    localparam int unsigned LawW   = $clog2(NLAW),
    localparam int unsigned EntryW = $clog2(2 * NLAW),
    localparam int unsigned TabW   = LawW + TxcWaveIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic strobe_i,
    input logic trig_i,

    // SETTINGS
    input txc_cfg_t                  cfg_i,
    input logic     [          31:0] prf_next_i,
    input logic     [TxcSeqLenW-1:0] seq_len_i,
    input logic                      trig_ext_i,
    input logic                      continuous_i,

    // COMMANDS
    input  logic arm_i,
    input  logic disarm_i,
    input  logic abort_i,
    output logic boundary_o, // pending swap and commit apply now

    // SEQUENCE TABLE
    output logic              tab_re_o,
    output logic [EntryW-1:0] tab_addr_o,
    input  logic [  TabW-1:0] tab_rdata_i,

    // FETCH
    output logic                        fetch_start_o,
    output logic      [       LawW-1:0] fetch_law_o,
    output logic      [TxcWaveIdxW-1:0] fetch_select_o,
    input  logic                        fetch_busy_i,
    input  logic                        fetch_done_i,
    input  logic                        fetch_skip_i,
    input  logic                        load_valid_i,
    input  txc_load_t [            3:0] load_i,

    // CHANNELS
    output logic              fire_o,
    output logic              chan_abort_o,
    output logic [TxcEnW-1:0] en_lead_o,
    output logic [TxcEnW-1:0] en_tail_o,
    input  logic              clip_i,        // any element clipped in the previous cycle
    output logic              blank_o,
    output logic              trig_o,

    // EVENTS
    output logic ev_strobe_err_o,
    output logic ev_wdog_o,
    output logic ev_bank_o,
    output logic ev_clip_o,
    output logic ev_arm_refused_o,
    output logic ev_shot_o,
    output logic ev_overrun_o,
    output logic ev_sweep_end_o,
    output logic ev_abort_end_o,

    // STATUS
    output logic                    armed_o,
    output logic                    busy_o,
    output logic                    next_ready_o,
    output logic                    held_o,
    output txc_phase_e              phase_o,
    output logic       [EntryW-1:0] pos_o
);

  localparam int unsigned FetchCycles = NCH / 4 + TxcFetchExtra;
  localparam int unsigned FetchW = $clog2(FetchCycles + 1);
  localparam logic [FetchW-1:0] FetchEnd = FetchW'(FetchCycles);
  localparam int unsigned SetupW = $clog2(TxcTSetup + 1);
  localparam int unsigned SpacingW = $clog2(CLK_PER_SAMPLE + 1);
  localparam logic [SpacingW-1:0] Spacing = SpacingW'(CLK_PER_SAMPLE);
  localparam int unsigned SpanW = TxcLenW + 1;  // floor(D) + L
  localparam int unsigned PlayW = SpanW + 2;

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

  assign ev_strobe_err_o = strobe_i && since_strobe_q < Spacing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_strobe_q <= Spacing;
    end else if (strobe_i) begin
      since_strobe_q <= SpacingW'(1);
    end else if (since_strobe_q < Spacing) begin
      since_strobe_q <= since_strobe_q + SpacingW'(1);
    end
  end

  // STATE
  txc_phase_e              phase_q;
  logic                    armed_q;
  logic                    held_q;
  logic                    next_ready_q;
  logic       [EntryW-1:0] pos_q;
  logic       [FetchW-1:0] fetch_count_q;  // 1 in b + 1, FetchEnd in b + T_FETCH, else 0
  logic                    fetch_skip_q;
  logic                    fetch_done_q;
  logic       [SetupW-1:0] setup_count_q;
  logic       [      31:0] wdog_left_q;
  logic       [      31:0] timer_left_q;
  logic       [ PlayW-1:0] play_left_q;
  logic                    fire_q;
  logic                    abandon_q;
  logic                    shot_end_q;
  logic                    clip_seen_q;
  logic                    chan_abort_q;
  logic                    blank_q;
  logic                    align_q;
  logic       [TxcEnW-1:0] en_lead_q;
  logic       [TxcEnW-1:0] en_tail_q;
  logic       [ SpanW-1:0] span_q;  // largest floor(D) + L of the loaded entry
  logic                    sounding_q;  // the loaded entry has an element that is not silent

  // COMMANDS
  logic                    arm_ok;
  logic                    command_cycle;

  assign arm_ok = arm_i && !armed_q && !busy_o;
  assign ev_arm_refused_o = arm_i && !arm_ok;
  assign command_cycle = arm_i || disarm_i || abort_i;
  assign ev_abort_end_o = abort_i;

  // FETCH PROGRESS
  logic fetching;
  logic fetch_end;
  logic fetch_ready;
  logic fetch_skipped;

  assign fetching = fetch_count_q != '0 && fetch_count_q != FetchEnd;
  assign fetch_end = fetch_count_q == FetchEnd;
  assign fetch_ready = fetch_end && armed_q && !fetch_skip_q;
  assign fetch_skipped = fetch_end && armed_q && fetch_skip_q;

  // TRIGGERS
  logic timer_hit;
  logic trigger;
  logic shot_busy;
  logic ready_now;
  logic pending;
  logic accept;

  assign timer_hit = armed_q && cfg_i.prf_period != '0 && timer_left_q <= 32'd1;
  assign trigger = trig_ext_i ? ext_trigger_q : timer_hit;
  assign shot_busy = phase_q != TxcPhaseIdle;
  assign ready_now = next_ready_q || fetch_ready;
  assign pending = armed_q && !shot_busy
                   && ((trigger && !command_cycle) || (held_q && !disarm_i && !abort_i));
  assign accept = pending && ((ready_now && !abandon_q) || fetch_ready);
  assign ev_overrun_o = trigger && armed_q && shot_busy && !command_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_left_q <= '0;
    end else if (arm_ok || timer_hit) begin
      timer_left_q <= prf_next_i;
    end else if (armed_q && timer_left_q > 32'd1) begin
      timer_left_q <= timer_left_q - 32'd1;
    end
  end

  // FIRE DECISION
  // From the last setup cycle on, a strobe fires the shot in the next cycle.
  logic deciding;
  logic fire_go;
  logic abandon_go;
  logic play_done;
  logic [PlayW-1:0] play_span;

  assign deciding = (phase_q == TxcPhaseSetup && setup_count_q == SetupW'(TxcTSetup)) ||
      phase_q == TxcPhaseWait;
  assign fire_go = deciding && !abort_i && (!align_q || strobe_i);
  // The watchdog gives up in the cycle in which the WDOG-th strobe check fails.
  assign abandon_go = deciding && !abort_i && align_q && !strobe_i && wdog_left_q == 32'd1;
  assign play_done = phase_q == TxcPhasePlay && play_left_q == '0;
  assign play_span = sounding_q ? PlayW'(TxcTTx) + PlayW'(en_lead_q) + PlayW'(span_q) + PlayW'(1) +
      PlayW'(en_tail_q) : '0;

  // CONSUMPTION
  // An entry is used up by its fire, its abandon or its skip. Only an armed block moves on.
  logic consume;
  logic last_entry;
  logic sweep_end;
  logic issue;
  logic boundary;

  assign consume = armed_q && (fire_q || abandon_q || fetch_skipped);
  assign last_entry = 32'(pos_q) + 1 >= 32'(seq_len_i);
  assign sweep_end = consume && last_entry && !disarm_i && !abort_i;
  assign boundary = arm_ok || (sweep_end && continuous_i);
  assign issue = boundary || (consume && !last_entry && !disarm_i && !abort_i);
  assign boundary_o = boundary;
  assign ev_sweep_end_o = sweep_end;
  assign ev_bank_o = fetch_skipped;
  assign ev_shot_o = fire_q;
  assign ev_wdog_o = abandon_q;

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= TxcPhaseIdle;
      armed_q       <= 1'b0;
      held_q        <= 1'b0;
      next_ready_q  <= 1'b0;
      pos_q         <= '0;
      fetch_count_q <= '0;
      setup_count_q <= '0;
      wdog_left_q   <= '0;
      play_left_q   <= '0;
      fire_q        <= 1'b0;
      abandon_q     <= 1'b0;
      shot_end_q    <= 1'b0;
      align_q       <= 1'b1;
      en_lead_q     <= '0;
      en_tail_q     <= '0;
    end else begin
      fire_q     <= fire_go;
      abandon_q  <= abandon_go;
      shot_end_q <= play_done && !abort_i;

      // Arm, disarm and the end of a single sweep
      if (arm_ok) begin
        armed_q <= 1'b1;
      end
      if (disarm_i || abort_i || (sweep_end && !continuous_i)) begin
        armed_q <= 1'b0;
      end

      // Held trigger
      held_q <= pending && !accept && !(sweep_end && !continuous_i);

      // Next entry
      if (fetch_ready) begin
        next_ready_q <= 1'b1;
      end
      if (fire_q || abandon_q || disarm_i || abort_i) begin
        next_ready_q <= 1'b0;
      end

      // Sweep position
      if (boundary || sweep_end || disarm_i || abort_i) begin
        pos_q <= '0;
      end else if (issue) begin
        pos_q <= pos_q + EntryW'(1);
      end

      // Fetch
      if (issue) begin
        fetch_count_q <= FetchW'(1);
      end else if (fetch_end) begin
        fetch_count_q <= '0;
      end else if (fetch_count_q != '0) begin
        fetch_count_q <= fetch_count_q + FetchW'(1);
      end

      // Shot phases
      case (phase_q)
        TxcPhaseIdle: begin
          if (accept) begin
            phase_q       <= TxcPhaseSetup;
            setup_count_q <= SetupW'(1);
          end
        end
        TxcPhaseSetup: begin
          setup_count_q <= setup_count_q + SetupW'(1);
          if (setup_count_q == SetupW'(1)) begin
            align_q     <= cfg_i.align;
            en_lead_q   <= cfg_i.en_lead;
            en_tail_q   <= cfg_i.en_tail;
            wdog_left_q <= cfg_i.wdog;
          end
          if (setup_count_q == SetupW'(TxcTSetup)) begin
            phase_q <= TxcPhaseWait;
          end
        end
        default: ;
      endcase

      if (deciding && !strobe_i && wdog_left_q > 32'd1) begin
        wdog_left_q <= wdog_left_q - 32'd1;
      end
      if (fire_go) begin
        phase_q     <= TxcPhasePlay;
        play_left_q <= play_span;
      end else if (abandon_go) begin
        phase_q <= TxcPhaseIdle;
      end
      if (phase_q == TxcPhasePlay) begin
        if (play_done) begin
          phase_q <= TxcPhaseIdle;
        end else begin
          play_left_q <= play_left_q - PlayW'(1);
        end
      end
      if (abort_i) begin
        phase_q <= TxcPhaseIdle;
      end
    end
  end

  // SPAN OF THE LOADED ENTRY
  // Taken from the load bus, so the shot end follows the same delays and lengths as the
  // elements and never waits on their busy flags. One register stage holds the four sums.
  logic [      3:0][SpanW-1:0] slot_span_q;
  logic [      3:0]            slot_sounding_q;
  logic                        slot_valid_q;
  logic [      1:0][SpanW-1:0] pair_span;
  logic [SpanW-1:0]            load_span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_span_q     <= '0;
      slot_sounding_q <= '0;
      slot_valid_q    <= 1'b0;
    end else begin
      slot_valid_q <= load_valid_i;
      for (int unsigned slot = 0; slot < 4; slot++) begin
        slot_sounding_q[slot] <= load_i[slot].weight != '0;
        slot_span_q[slot] <= load_i[slot].weight == '0 ? '0 :
            SpanW'(load_i[slot].delay[TxcDelayW-1:TxcDelayFracW]) +
            SpanW'(load_i[slot].desc.length);
      end
    end
  end

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    assign pair_span[pair] = slot_span_q[2*pair] > slot_span_q[2*pair+1] ?
        slot_span_q[2*pair] : slot_span_q[2*pair+1];
  end

  assign load_span = pair_span[0] > pair_span[1] ? pair_span[0] : pair_span[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q       <= '0;
      sounding_q   <= 1'b0;
      fetch_skip_q <= 1'b0;
      fetch_done_q <= 1'b0;
    end else begin
      if (fetch_start_o) begin
        span_q       <= '0;
        sounding_q   <= 1'b0;
        fetch_skip_q <= 1'b0;
        fetch_done_q <= 1'b0;
      end else begin
        if (slot_valid_q && |slot_sounding_q) begin
          sounding_q <= 1'b1;
          if (load_span > span_q) begin
            span_q <= load_span;
          end
        end
        if (fetch_skip_i) begin
          fetch_skip_q <= 1'b1;
        end
        if (fetch_done_i) begin
          fetch_done_q <= 1'b1;
        end
      end
    end
  end

  // TABLE READ AND FETCH START
  logic tab_valid_q;

  assign tab_re_o = fetch_count_q == FetchW'(1);
  assign tab_addr_o = pos_q;
  assign fetch_start_o = tab_valid_q;
  assign fetch_law_o = tab_rdata_i[LawW-1:0];
  assign fetch_select_o = tab_rdata_i[LawW+:TxcWaveIdxW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= tab_re_o;
    end
  end

  // CLIP AND ABORT
  // Clips count only while the shot plays, so the tail of an aborted shot adds none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_seen_q  <= 1'b0;
      chan_abort_q <= 1'b0;
      blank_q      <= 1'b0;
    end else begin
      chan_abort_q <= abort_i;
      if (abort_i || shot_end_q) begin
        clip_seen_q <= 1'b0;
      end else if (phase_q == TxcPhasePlay && clip_i) begin
        clip_seen_q <= 1'b1;
      end
      if (abort_i) begin
        blank_q <= 1'b1;
      end else if (fire_q) begin
        blank_q <= 1'b0;
      end
    end
  end

  assign ev_clip_o    = shot_end_q && (clip_seen_q || clip_i);

  // OUTPUTS
  assign fire_o       = fire_q;
  assign trig_o       = fire_q;
  assign chan_abort_o = chan_abort_q;
  assign blank_o      = blank_q;
  assign en_lead_o    = en_lead_q;
  assign en_tail_o    = en_tail_q;

  assign armed_o      = armed_q;
  assign busy_o       = shot_busy || fetching;
  assign next_ready_o = ready_now;
  assign held_o       = held_q;
  assign phase_o      = phase_q;
  assign pos_o        = pos_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(seq_param_a, TxcTSetup >= 2 && CLK_PER_SAMPLE >= 2)
  `NPA_ASSERT(fetch_ends_in_time_a, fetch_end |-> !fetch_busy_i && (fetch_done_q || fetch_skip_q))
  `NPA_ASSERT(fetch_not_while_fetching_a, issue |-> !fetching)
  `NPA_ASSERT(fetch_start_idle_a, fetch_start_o |-> !fetch_busy_i)
  `NPA_ASSERT(one_fetch_result_a, !(fetch_done_i && fetch_skip_i))
  `NPA_ASSERT(load_after_fire_a,
              load_valid_i |-> phase_q != TxcPhaseSetup && phase_q != TxcPhaseWait)
  `NPA_ASSERT(accept_when_idle_a, accept |-> phase_q == TxcPhaseIdle && ready_now)
  `NPA_ASSERT(held_only_armed_a, held_q |-> armed_q)
  `NPA_ASSERT(timer_trigger_armed_a, timer_hit |-> armed_q)
  `NPA_ASSERT_KNOWN(outputs_known_a, {fire_o, trig_o, blank_o, boundary_o, busy_o})
  `NPA_COVER(held_accept_c, accept && held_q)
  `NPA_COVER(sweep_wrap_c, boundary && !arm_ok)
  `NPA_COVER(abort_at_fire_c, abort_i && fire_q)

endmodule
