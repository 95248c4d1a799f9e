// Gate engine of one beam, with a result buffer that holds the last record's outcome.
`include "npa_assert.svh"

module npa_gate_unit
  import npa_pkg::*;
#(
    parameter int unsigned IDX_W = 14,
    parameter int unsigned LEN_W = 15
) (
    input logic clk_i,
    input logic rst_ni,

    // ITEMS OF THIS BEAM
    input logic             start_i,
    input logic             sample_i,
    input logic             end_i,
    input logic             abort_i,
    input logic [IDX_W-1:0] idx_i,
    input logic [ EnvW-1:0] gained_i,
    input logic [ EnvW-1:0] ungained_i,
    input logic             trunc_i,
    input logic             ovr_i,
    input logic             clamp_i,

    // RECORD SETTINGS
    input gate_cfg_t [Ngate-1:0] cfg_i,
    input logic      [ LawW-1:0] law_i,
    input logic      [     15:0] entry_i,
    input logic      [LEN_W-1:0] rec_len_i,

    // RECORD STATUS
    output logic open_o,
    output logic complete_o,
    output logic last_sample_o,

    // RESULT BUFFER
    output logic                                 res_valid_o,
    input  logic                                 res_take_i,
    output logic                                 res_abort_o,
    output logic                                 res_trunc_o,
    output logic                                 res_ovr_o,
    output logic                                 res_clamp_o,
    output logic [          LawW-1:0]            res_law_o,
    output logic [              15:0]            res_entry_o,
    output logic [         LEN_W-1:0]            res_len_o,
    output logic [         Ngate-1:0]            res_open_o,
    output logic [         Ngate-1:0]            res_crossed_o,
    output logic [         Ngate-1:0]            res_cross_first_o,
    output logic [         Ngate-1:0][IDX_W-1:0] res_cross_idx_o,
    output logic [         Ngate-1:0][   EnvW:0] res_cross_num_o,
    output logic [         Ngate-1:0][ EnvW-1:0] res_cross_den_o,
    output logic [         Ngate-1:0][ EnvW-1:0] res_peak_e_o,
    output logic [         Ngate-1:0][IDX_W-1:0] res_peak_idx_o,
    output logic [         Ngate-1:0]            res_fit_valid_o,
    output logic [         Ngate-1:0][IDX_W-1:0] res_fit_idx_o,
    output logic [         Ngate-1:0][ EnvW-1:0] res_fit_a_o,
    output logic [         Ngate-1:0][ EnvW-1:0] res_fit_b_o,
    output logic [         Ngate-1:0][ EnvW-1:0] res_fit_e_o,
    output logic [$clog2(Nmax+1)-1:0]            res_max_count_o,
    output logic [          Nmax-1:0][ EnvW-1:0] res_max_e_o,
    output logic [          Nmax-1:0][IDX_W-1:0] res_max_idx_o
);

  localparam int unsigned CountW = $clog2(Nmax + 1);
  localparam int unsigned ThrShift = 6;

  typedef enum logic [2:0] {
    GateOff    = 3'd0,
    GateArm    = 3'd1,  // following gate waiting for gate A to cross
    GateWait   = 3'd2,
    GateActive = 3'd3,
    GateDone   = 3'd4
  } gate_state_e;

  // RECORD STATE
  logic                         open_q;
  logic                         complete_q;
  logic [       1:0]            seen_q;  // samples of this record so far, saturating
  logic [ IDX_W-1:0]            last_idx_q;
  logic [ LEN_W-1:0]            len_q;
  logic                         last_sample;
  logic                         close;
  logic                         close_abort;

  // SAMPLE HISTORY
  logic [  EnvW-1:0]            e_prev1_q;
  logic [  EnvW-1:0]            e_prev2_q;
  logic [  EnvW-1:0]            u_prev1_q;
  logic [  EnvW-1:0]            u_prev2_q;
  logic [ IDX_W-1:0]            idx_prev_q;

  // LATEST LOCAL MAXIMUM OF U
  logic                         lm_now;
  logic                         lm_valid_q;
  logic [ IDX_W-1:0]            lm_idx_q;
  logic [  EnvW-1:0]            lm_a_q;
  logic [  EnvW-1:0]            lm_b_q;
  logic [  EnvW-1:0]            lm_e_q;
  logic                         falling;

  // GATE A LINKS
  logic                         a_cross_now;
  logic                         a_in_win;

  // GATE A MAXIMA
  logic [       1:0]            a_win_cnt_q;  // gate A window samples before this one, saturating
  logic                         max_cand;
  logic [CountW-1:0]            max_count_q;
  logic [  Nmax-1:0][ EnvW-1:0] max_e_q;
  logic [  Nmax-1:0][IDX_W-1:0] max_idx_q;
  logic [  Nmax-1:0]            max_ge;

  // RESULT VALID
  logic                         res_valid_q;

  assign last_sample = sample_i && idx_i == last_idx_q;
  assign close = open_q && (end_i || abort_i);
  assign close_abort = abort_i || !complete_q;

  // RECORD CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      complete_q  <= 1'b0;
      seen_q      <= '0;
      lm_valid_q  <= 1'b0;
      a_win_cnt_q <= '0;
      max_count_q <= '0;
      res_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        open_q      <= 1'b1;
        complete_q  <= 1'b0;
        seen_q      <= '0;
        lm_valid_q  <= 1'b0;
        a_win_cnt_q <= '0;
        max_count_q <= '0;
      end else if (close) begin
        open_q <= 1'b0;
      end else if (sample_i) begin
        if (last_sample) begin
          complete_q <= 1'b1;
        end
        if (seen_q != 2'd2) begin
          seen_q <= seen_q + 1'b1;
        end
        if (lm_now) begin
          lm_valid_q <= 1'b1;
        end
        if (a_in_win && a_win_cnt_q != 2'd2) begin
          a_win_cnt_q <= a_win_cnt_q + 1'b1;
        end
        if (max_cand && max_count_q != CountW'(Nmax)) begin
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
      last_idx_q <= IDX_W'(rec_len_i - 1'b1);
      len_q      <= rec_len_i;
    end
    if (sample_i) begin
      e_prev1_q  <= gained_i;
      e_prev2_q  <= e_prev1_q;
      u_prev1_q  <= ungained_i;
      u_prev2_q  <= u_prev1_q;
      idx_prev_q <= idx_i;
    end
    if (sample_i && lm_now) begin
      lm_idx_q <= idx_prev_q;
      lm_a_q   <= u_prev2_q;
      lm_b_q   <= u_prev1_q;
      lm_e_q   <= ungained_i;
    end
  end

  // LOCAL MAXIMUM OF U AT THE PREVIOUS SAMPLE
  assign lm_now  = sample_i && seen_q == 2'd2 && u_prev2_q <= u_prev1_q && u_prev1_q > ungained_i;
  assign falling = seen_q != '0 && ungained_i < u_prev1_q;

  // GATES
  for (genvar g = 0; g < Ngate; g++) begin : g_gate
    gate_state_e             state_q;
    gate_state_e             state_now;
    logic        [     15:0] delay_q;  // samples left before the window
    logic        [     15:0] remain_q;  // window samples not yet seen
    logic                    opened_q;
    logic                    crossed_q;
    logic                    cross_first_q;
    logic        [IDX_W-1:0] cross_idx_q;
    logic        [   EnvW:0] cross_num_q;
    logic        [ EnvW-1:0] cross_den_q;
    logic        [ EnvW-1:0] peak_e_q;
    logic        [IDX_W-1:0] peak_idx_q;
    logic                    pending_q;  // waiting for the first local maximum after the peak
    logic                    fit_valid_q;
    logic        [IDX_W-1:0] fit_idx_q;
    logic        [ EnvW-1:0] fit_a_q;
    logic        [ EnvW-1:0] fit_b_q;
    logic        [ EnvW-1:0] fit_e_q;
    logic        [ EnvW-1:0] threshold;
    logic                    first_now;
    logic                    in_win;
    logic                    cross_now;
    logic                    peak_now;
    logic                    take_lm_now;
    gate_state_e             state_init;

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
    assign take_lm_now = lm_now && (peak_now ? falling : pending_q);

    // WINDOW AND FLAGS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q     <= GateOff;
        opened_q    <= 1'b0;
        crossed_q   <= 1'b0;
        pending_q   <= 1'b0;
        fit_valid_q <= 1'b0;
      end else if (start_i) begin
        state_q     <= (cfg_i[g].enable && cfg_i[g].length != '0) ? state_init : GateOff;
        opened_q    <= 1'b0;
        crossed_q   <= 1'b0;
        pending_q   <= 1'b0;
        fit_valid_q <= 1'b0;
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

        // A new peak on falling U takes the latest maximum below it, else waits for the next one.
        if (peak_now) begin
          pending_q   <= !falling;
          fit_valid_q <= falling && (lm_now || lm_valid_q);
        end else if (pending_q && lm_now) begin
          pending_q   <= 1'b0;
          fit_valid_q <= 1'b1;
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

      if (take_lm_now) begin
        fit_idx_q <= idx_prev_q;
        fit_a_q   <= u_prev2_q;
        fit_b_q   <= u_prev1_q;
        fit_e_q   <= ungained_i;
      end else if (peak_now && falling) begin
        fit_idx_q <= lm_idx_q;
        fit_a_q   <= lm_a_q;
        fit_b_q   <= lm_b_q;
        fit_e_q   <= lm_e_q;
      end
    end

    // RESULT COPY
    always_ff @(posedge clk_i) begin
      if (close) begin
        res_open_o[g]        <= opened_q && !close_abort;
        res_crossed_o[g]     <= crossed_q;
        res_cross_first_o[g] <= cross_first_q;
        res_cross_idx_o[g]   <= cross_idx_q;
        res_cross_num_o[g]   <= cross_num_q;
        res_cross_den_o[g]   <= cross_den_q;
        res_peak_e_o[g]      <= peak_e_q;
        res_peak_idx_o[g]    <= peak_idx_q;
        res_fit_valid_o[g]   <= fit_valid_q;
        res_fit_idx_o[g]     <= fit_idx_q;
        res_fit_a_o[g]       <= fit_a_q;
        res_fit_b_o[g]       <= fit_b_q;
        res_fit_e_o[g]       <= fit_e_q;
      end
    end

    `NPA_ASSERT(a_window_ends, sample_i && in_win |-> remain_q != '0)
    `NPA_ASSERT(a_fit_ordered, fit_valid_q && !pending_q |-> fit_idx_q >= 1)
  end

  // GATE A MAXIMA, SORTED BY AMPLITUDE, TIES BY INDEX
  assign max_cand = a_in_win && a_win_cnt_q == 2'd2 && e_prev2_q <= e_prev1_q &&
                    e_prev1_q > gained_i;

  for (genvar k = 0; k < Nmax; k++) begin : g_max
    logic             above_ge;
    logic [ EnvW-1:0] above_e;
    logic [IDX_W-1:0] above_idx;

    if (k == 0) begin : g_top
      assign above_ge  = 1'b1;
      assign above_e   = '0;
      assign above_idx = '0;
    end else begin : g_below
      assign above_ge  = max_ge[k-1];
      assign above_e   = max_e_q[k-1];
      assign above_idx = max_idx_q[k-1];
    end

    assign max_ge[k] = CountW'(k) < max_count_q && max_e_q[k] >= e_prev1_q;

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
      res_abort_o     <= close_abort;
      res_trunc_o     <= !close_abort && trunc_i;
      res_ovr_o       <= !abort_i && ovr_i;
      res_clamp_o     <= !abort_i && clamp_i;
      res_law_o       <= law_i;
      res_entry_o     <= entry_i;
      res_len_o       <= len_q;
      res_max_count_o <= close_abort ? '0 : max_count_q;
      res_max_e_o     <= max_e_q;
      res_max_idx_o   <= max_idx_q;
    end
  end

  assign open_o        = open_q;
  assign complete_o    = complete_q;
  assign last_sample_o = last_sample && open_q;
  assign res_valid_o   = res_valid_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_idx_param, IDX_W >= 2 && LEN_W > IDX_W - 1)
  `NPA_ASSERT(a_one_item, $onehot0({start_i, sample_i, end_i}))
  `NPA_ASSERT(a_start_closed, start_i |-> !open_q)
  `NPA_ASSERT(a_sample_open, sample_i |-> open_q)
  `NPA_ASSERT(a_end_open, end_i |-> open_q)
  `NPA_ASSERT(a_buffer_free, close |-> !res_valid_q || res_take_i)
  `NPA_ASSERT(a_take_full, res_take_i |-> res_valid_q)
  `NPA_ASSERT(a_max_sorted, max_count_q >= 2 |-> max_e_q[0] >= max_e_q[1])
  `NPA_ASSERT(a_max_bound, max_count_q <= CountW'(Nmax))
  `NPA_ASSERT_KNOWN(a_open_known, open_q)
  `NPA_ASSERT_KNOWN(a_res_valid_known, res_valid_q)
  `NPA_COVER(c_max_full, max_cand && max_count_q == CountW'(Nmax))
  `NPA_COVER(c_abort_close, close && abort_i)
  `NPA_COVER(c_follow_open, g_gate[1].state_q == GateArm && a_cross_now)

endmodule
