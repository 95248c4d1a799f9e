// Gate engine of one beam, with a result buffer that holds the last record's outcome.
`include "npa_assert.svh"

module npa_gate_unit
  import npa_pkg::*;
  import npa_gate_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ITEMS OF THIS BEAM
    input logic                start_i,
    input logic                sample_i,
    input logic                end_i,
    input logic                abort_i,
    input logic [GateIdxW-1:0] idx_i,
    input logic [    EnvW-1:0] gained_i,
    input logic [    EnvW-1:0] ungained_i,
    input logic                trunc_i,
    input logic                ovr_i,
    input logic                clamp_i,

    // RECORD SETTINGS
    input gate_cfg_t [    Ngate-1:0] cfg_i,
    input logic      [     LawW-1:0] law_i,
    input logic      [         15:0] entry_i,
    input logic      [ GateLenW-1:0] rec_len_i,
    input logic      [SpanLog2W-1:0] fit_span_log2_i,

    // RECORD STATUS
    output logic open_o,
    output logic complete_o,
    output logic last_sample_o,

    // RESULT BUFFER
    output logic         res_valid_o,
    input  logic         res_take_i,
    output gate_result_t res_o
);

  localparam int unsigned ThrShift = 6;
  localparam int unsigned HistDepth = SpanMax + 1;

  typedef enum logic [2:0] {
    GateOff    = 3'd0,
    GateArm    = 3'd1,  // following gate waiting for gate A to cross
    GateWait   = 3'd2,
    GateActive = 3'd3,
    GateDone   = 3'd4
  } gate_state_e;

  // RECORD STATE
  logic open_q;
  logic complete_q;
  logic trunc_q;  // a data beat of this record was dropped
  logic [1:0] seen_q;  // samples of this record so far, saturating
  logic [GateIdxW-1:0] last_idx_q;
  logic [GateLenW-1:0] len_q;
  logic [SpanLog2W-1:0] span_log2_q;
  logic last_sample;
  logic close;
  logic close_abort;

  // SAMPLE HISTORY
  logic [EnvW-1:0] e_prev1_q;
  logic [EnvW-1:0] e_prev2_q;
  logic [HistDepth-1:0][EnvW-1:0] u_hist_q;  // U[n-1-j] at entry j
  logic [GateIdxW-1:0] idx_prev_q;

  // FIT SPAN
  logic [GateIdxW-1:0] span;
  logic [GateIdxW-1:0] due_idx;  // the centre whose U[c+k] is the current sample
  logic [EnvW-1:0] u_outer;  // U[c-k] of the centre c = n - 1

  // LATEST LOCAL MAXIMUM OF U
  logic lm_now;
  fit_cand_t lm_q;
  fit_cand_t lm_found;
  fit_cand_t lm_new;
  fit_cand_t lm_view;
  logic falling;

  // GATE A LINKS
  logic a_cross_now;
  logic a_in_win;

  // GATE A MAXIMA
  logic [1:0] a_win_cnt_q;  // gate A window samples so far, saturating
  logic max_cand;
  logic [MaxCountW-1:0] max_count_q;
  logic [Nmax-1:0][EnvW-1:0] max_e_q;
  logic [Nmax-1:0][GateIdxW-1:0] max_idx_q;
  logic [Nmax-1:0] max_ge;

  // RESULT VALID
  logic res_valid_q;

  assign last_sample = sample_i && idx_i == last_idx_q;
  assign close = open_q && (end_i || abort_i);
  assign close_abort = abort_i || !complete_q;

  // RECORD CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      complete_q  <= 1'b0;
      trunc_q     <= 1'b0;
      seen_q      <= '0;
      a_win_cnt_q <= '0;
      max_count_q <= '0;
      res_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        open_q      <= 1'b1;
        complete_q  <= 1'b0;
        trunc_q     <= 1'b0;
        seen_q      <= '0;
        a_win_cnt_q <= '0;
        max_count_q <= '0;
      end else if (close) begin
        open_q <= 1'b0;
      end else if (sample_i) begin
        trunc_q <= trunc_q || trunc_i;
        if (last_sample) begin
          complete_q <= 1'b1;
        end
        if (seen_q != 2'd2) begin
          seen_q <= seen_q + 1'b1;
        end
        if (a_in_win && a_win_cnt_q != 2'd2) begin
          a_win_cnt_q <= a_win_cnt_q + 1'b1;
        end
        if (max_cand && max_count_q != MaxCountW'(Nmax)) begin
          max_count_q <= max_count_q + 1'b1;
        end
      end

      if (close) begin
        res_valid_q <= 1'b1;
      end else if (res_take_i) begin
        res_valid_q <= 1'b0;
      end
    end
  end

  // RECORD DATA
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      last_idx_q  <= GateIdxW'(rec_len_i - 1'b1);
      len_q       <= rec_len_i;
      span_log2_q <= fit_span_log2_i;
    end
    if (sample_i) begin
      e_prev1_q  <= gained_i;
      e_prev2_q  <= e_prev1_q;
      u_hist_q   <= {u_hist_q[HistDepth-2:0], ungained_i};
      idx_prev_q <= idx_i;
    end
  end

  // FIT SPAN
  assign span    = GateIdxW'(1) << span_log2_q;
  assign due_idx = idx_i - span;

  always_comb begin
    case (span_log2_q)
      2'd0:    u_outer = u_hist_q[1];
      2'd1:    u_outer = u_hist_q[2];
      2'd2:    u_outer = u_hist_q[4];
      default: u_outer = u_hist_q[8];
    endcase
  end

  // LOCAL MAXIMUM OF U AT THE PREVIOUS SAMPLE
  assign lm_now  = sample_i && seen_q == 2'd2 && u_hist_q[1] <= u_hist_q[0] &&
                   u_hist_q[0] > ungained_i;
  assign falling = seen_q != '0 && ungained_i < u_hist_q[0];

  // A centre found now takes U[c+k] at once when k is 1.
  always_comb begin
    lm_found         = '0;
    lm_found.found   = 1'b1;
    lm_found.wait_e  = 1'b1;
    lm_found.span_ok = idx_prev_q >= span && u_outer <= u_hist_q[0];
    lm_found.idx     = idx_prev_q;
    lm_found.a       = u_outer;
    lm_found.b       = u_hist_q[0];
  end

  assign lm_new  = fit_advance(lm_found, lm_found.idx == due_idx, ungained_i);
  assign lm_view = lm_now ? lm_new : fit_advance(lm_q, lm_q.idx == due_idx, ungained_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lm_q <= '0;
    end else if (start_i) begin
      lm_q <= '0;
    end else if (sample_i) begin
      lm_q <= lm_view;
    end
  end

  // GATES
  for (genvar g = 0; g < Ngate; g++) begin : g_gate
    gate_state_e state_q;
    gate_state_e state_now;
    logic [15:0] delay_q;  // samples left before the window
    logic [15:0] remain_q;  // window samples not yet seen
    logic opened_q;
    logic crossed_q;
    logic cross_first_q;
    logic [GateIdxW-1:0] cross_idx_q;
    logic [EnvW:0] cross_num_q;
    logic [EnvW-1:0] cross_den_q;
    logic [EnvW-1:0] peak_e_q;
    logic [GateIdxW-1:0] peak_idx_q;
    logic pending_q;  // waiting for the first local maximum at or after the peak
    fit_cand_t fit_q;
    logic [EnvW-1:0] threshold;
    logic first_now;
    logic in_win;
    logic cross_now;
    logic peak_now;
    gate_state_e state_init;

    assign threshold = {cfg_i[g].threshold, ThrShift'(0)};

    if (g == 0) begin : g_lead
      assign state_now   = state_q;
      assign a_cross_now = cross_now;
      assign a_in_win    = in_win;
      assign state_init  = GateWait;

      `NPA_ASSERT(a_lead_never_armed, state_q != GateArm)
    end else begin : g_follow
      assign state_now  = (state_q == GateArm && a_cross_now) ? GateWait : state_q;
      assign state_init = cfg_i[g].follow ? GateArm : GateWait;
    end

    assign first_now = sample_i && state_now == GateWait && delay_q == '0;
    assign in_win = first_now || (sample_i && state_now == GateActive);
    assign cross_now = in_win && !crossed_q && gained_i >= threshold;
    assign peak_now = in_win && (first_now || gained_i > peak_e_q);

    // WINDOW AND FLAGS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q   <= GateOff;
        opened_q  <= 1'b0;
        crossed_q <= 1'b0;
      end else if (start_i) begin
        state_q   <= (cfg_i[g].enable && cfg_i[g].length != '0) ? state_init : GateOff;
        opened_q  <= 1'b0;
        crossed_q <= 1'b0;
      end else if (sample_i) begin
        if (in_win) begin
          opened_q <= 1'b1;
          state_q  <= (remain_q == 16'd1) ? GateDone : GateActive;
        end else begin
          state_q <= state_now;
        end
        if (cross_now) begin
          crossed_q <= 1'b1;
        end
      end
    end

    // FIT CENTRE
    // A new peak on falling U takes the latest local maximum below it, else waits for the
    // next one. A centre taken before its U[c+k] has arrived keeps watching for that sample.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        fit_q     <= '0;
      end else if (start_i) begin
        pending_q <= 1'b0;
        fit_q     <= '0;
      end else if (sample_i) begin
        if (peak_now) begin
          pending_q <= !falling;
          fit_q     <= falling ? lm_view : '0;
        end else if (pending_q && lm_now) begin
          pending_q <= 1'b0;
          fit_q     <= lm_new;
        end else begin
          fit_q <= fit_advance(fit_q, fit_q.idx == due_idx, ungained_i);
        end
      end
    end

    // WINDOW COUNTS AND VALUES
    always_ff @(posedge clk_i) begin
      if (start_i) begin
        delay_q  <= cfg_i[g].start;
        remain_q <= cfg_i[g].length;
      end else if (sample_i) begin
        if (in_win) begin
          remain_q <= remain_q - 1'b1;
        end else if (state_now == GateWait) begin
          delay_q <= delay_q - 1'b1;
        end
      end

      if (cross_now) begin
        cross_first_q <= first_now;
        cross_idx_q   <= idx_i;
        cross_num_q   <= {1'b0, threshold} - {1'b0, e_prev1_q};
        cross_den_q   <= gained_i - e_prev1_q;
      end

      if (peak_now) begin
        peak_e_q   <= gained_i;
        peak_idx_q <= idx_i;
      end
    end

    // RESULT COPY
    always_ff @(posedge clk_i) begin
      if (close) begin
        res_o.gate[g].open        <= opened_q && !close_abort;
        res_o.gate[g].crossed     <= crossed_q;
        res_o.gate[g].cross_first <= cross_first_q;
        res_o.gate[g].cross_idx   <= cross_idx_q;
        res_o.gate[g].cross_num   <= cross_num_q;
        res_o.gate[g].cross_den   <= cross_den_q;
        res_o.gate[g].peak_e      <= peak_e_q;
        res_o.gate[g].peak_idx    <= peak_idx_q;
        res_o.gate[g].fit_found   <= fit_q.found;
        res_o.gate[g].fit_valid   <= fit_q.found && fit_q.span_ok && !fit_q.wait_e;
        res_o.gate[g].fit_idx     <= fit_q.idx;
        res_o.gate[g].fit_a       <= fit_q.a;
        res_o.gate[g].fit_b       <= fit_q.b;
        res_o.gate[g].fit_e       <= fit_q.e;
      end
    end

    `NPA_ASSERT(a_window_ends, sample_i && in_win |-> remain_q != '0)
    `NPA_ASSERT(a_pending_empty, pending_q |-> !fit_q.found)
    `NPA_ASSERT(a_fit_centre, fit_q.found |-> fit_q.idx >= GateIdxW'(1))
    `NPA_ASSERT(a_fit_outer_ahead,
                sample_i && fit_q.found && fit_q.wait_e |->
                (GateIdxW + 1)'(fit_q.idx) + (GateIdxW + 1)'(span) >= (GateIdxW + 1)'(idx_i))
    `NPA_ASSERT(
        a_fit_outer_below,
        fit_q.found && !fit_q.wait_e && fit_q.span_ok |-> fit_q.a <= fit_q.b && fit_q.e <= fit_q.b)
    `NPA_COVER(c_fit_late_outer, close && fit_q.found && fit_q.wait_e)
    `NPA_COVER(c_fit_outer_high, close && fit_q.found && !fit_q.wait_e && !fit_q.span_ok)
    `NPA_COVER(c_fit_taken_waiting, sample_i && peak_now && falling && !lm_now && lm_q.wait_e)
  end

  // GATE A MAXIMA, SORTED BY AMPLITUDE, TIES BY INDEX
  assign max_cand = a_in_win && a_win_cnt_q == 2'd2 && e_prev2_q <= e_prev1_q &&
                    e_prev1_q > gained_i;

  for (genvar k = 0; k < Nmax; k++) begin : g_max
    logic                above_ge;
    logic [    EnvW-1:0] above_e;
    logic [GateIdxW-1:0] above_idx;

    if (k == 0) begin : g_top
      assign above_ge  = 1'b1;
      assign above_e   = '0;
      assign above_idx = '0;
    end else begin : g_below
      assign above_ge  = max_ge[k-1];
      assign above_e   = max_e_q[k-1];
      assign above_idx = max_idx_q[k-1];
    end

    assign max_ge[k] = MaxCountW'(k) < max_count_q && max_e_q[k] >= e_prev1_q;

    always_ff @(posedge clk_i) begin
      if (sample_i && max_cand && !max_ge[k]) begin
        max_e_q[k]   <= above_ge ? e_prev1_q : above_e;
        max_idx_q[k] <= above_ge ? idx_prev_q : above_idx;
      end
    end
  end

  // RESULT HEADER
  always_ff @(posedge clk_i) begin
    if (close) begin
      res_o.aborted   <= close_abort;
      res_o.trunc     <= trunc_q || (end_i && trunc_i);
      res_o.ovr       <= !abort_i && ovr_i;
      res_o.clamp     <= !abort_i && clamp_i;
      res_o.law       <= law_i;
      res_o.entry     <= entry_i;
      res_o.len       <= len_q;
      res_o.span_log2 <= span_log2_q;
      res_o.max_count <= close_abort ? '0 : max_count_q;
      res_o.max_e     <= max_e_q;
      res_o.max_idx   <= max_idx_q;
    end
  end

  assign open_o        = open_q;
  assign complete_o    = complete_q;
  assign last_sample_o = last_sample && open_q;
  assign res_valid_o   = res_valid_q;

  // ASSERTIONS
  `NPA_ASSERT(a_one_item, $onehot0({start_i, sample_i, end_i}))
  `NPA_ASSERT(a_start_closed, start_i |-> !open_q)
  `NPA_ASSERT(a_sample_open, sample_i |-> open_q)
  `NPA_ASSERT(a_end_open, end_i |-> open_q)
  `NPA_ASSERT(a_sample_order, sample_i && seen_q != '0 |-> idx_i == idx_prev_q + 1'b1)
  `NPA_ASSERT(a_buffer_free, close |-> !res_valid_q || res_take_i)
  `NPA_ASSERT(a_take_full, res_take_i |-> res_valid_q)
  `NPA_ASSERT(a_max_sorted, max_count_q >= 2 |-> max_e_q[0] >= max_e_q[1])
  `NPA_ASSERT(a_max_bound, max_count_q <= MaxCountW'(Nmax))
  `NPA_ASSERT(a_latest_centre, lm_q.found |-> lm_q.idx < idx_prev_q)
  `NPA_ASSERT_KNOWN(a_open_known, open_q)
  `NPA_ASSERT_KNOWN(a_res_valid_known, res_valid_q)
  `NPA_COVER(c_max_full, max_cand && max_count_q == MaxCountW'(Nmax))
  `NPA_COVER(c_abort_close, close && abort_i)
  `NPA_COVER(c_follow_open, g_gate[1].state_q == GateArm && a_cross_now)
  `NPA_COVER(c_span_widest, start_i && fit_span_log2_i == '1)

endmodule
