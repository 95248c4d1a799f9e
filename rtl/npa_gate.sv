// Gates of every beam, gate result formatting and the gate stream.
`include "npa_assert.svh"

module npa_gate
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // SETTINGS AND DESCRIPTORS
    input logic      [$clog2(RecLenMax+1)-1:0] rec_len_i,
    input logic                                desc_valid_i,
    input rec_desc_t                           desc_i,

    // ENVELOPE ITEMS
    input logic                 env_valid_i,
    input slot_tag_t            env_tag_i,
    input logic      [EnvW-1:0] env_gained_i,
    input logic      [EnvW-1:0] env_ungained_i,
    input logic                 env_trunc_i,

    // GATE STREAM
    output logic [AxisDw-1:0] m_gate_tdata_o,
    output logic [TuserW-1:0] m_gate_tuser_o,
    output logic              m_gate_tlast_o,
    output logic              m_gate_tvalid_o,
    input  logic              m_gate_tready_i,

    // STATUS AND EVENTS
    output logic idle_o,
    output logic ev_gate_drop_o,
    output logic ev_sweep_end_o
);

  localparam int unsigned IdxW = $clog2(RecLenMax);
  localparam int unsigned LenW = $clog2(RecLenMax + 1);
  localparam int unsigned CountW = $clog2(Nmax + 1);
  localparam int unsigned QuotW = 4;  // fit quotient, 0 to 8
  localparam int unsigned CrossQuotW = 5;  // crossing quotient, 16 when E[n] equals 64 T
  localparam int unsigned DivW = EnvW + 6;
  localparam int unsigned BeatW = $clog2(GateBeats);
  localparam int unsigned DescW = $bits(rec_desc_t);
  localparam int unsigned OrderDepth = 2 * NBEAM + 2;
  localparam int unsigned OrderW = NBEAM + 1;
  localparam int unsigned FifoW = AxisDw + TuserW + 1;
  localparam int unsigned FifoCountW = $clog2(GateFifoDepth + 1);
  localparam int unsigned FifoRoomMax = GateFifoDepth - GateBeats;
  localparam int unsigned AmpW = 16;
  localparam int unsigned AmpShift = 6;
  localparam int unsigned FracW = 4;  // 1/16 sample
  localparam int unsigned PostLimit = 254;  // posting bound less the FIFO latency

  typedef enum logic [2:0] {
    FmtIdle   = 3'd0,
    FmtSelect = 3'd1,
    FmtPrep1  = 3'd2,
    FmtPrep2  = 3'd3,
    FmtPrep3  = 3'd4,
    FmtDiv    = 3'd5,
    FmtFinal  = 3'd6,
    FmtWrite  = 3'd7
  } fmt_state_e;

  function automatic logic [AmpW-1:0] amp16(input logic [EnvW-1:0] value);
    logic [EnvW:0] rounded;
    rounded = {1'b0, value} + (EnvW + 1)'(32);
    return rounded[EnvW] ? '1 : rounded[AmpShift+:AmpW];
  endfunction

  // INPUT REGISTER
  logic                  in_valid_q;
  slot_tag_t             in_tag_q;
  logic      [ EnvW-1:0] in_gained_q;
  logic      [ EnvW-1:0] in_ungained_q;
  logic                  in_trunc_q;
  logic                  in_data;
  logic                  is_start;
  logic                  is_sample;
  logic                  is_end;
  logic                  is_abort;
  logic                  is_sweep_end;
  logic      [BeamW-1:0] in_beam;
  logic      [ IdxW-1:0] in_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= env_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (env_valid_i) begin
      in_tag_q      <= env_tag_i;
      in_gained_q   <= env_gained_i;
      in_ungained_q <= env_ungained_i;
      in_trunc_q    <= env_trunc_i;
    end
  end

  assign in_data      = in_valid_q && in_tag_q.kind == SlotData;
  assign is_start     = in_data && in_tag_q.first;
  assign is_end       = in_data && in_tag_q.last && !in_tag_q.first;
  assign is_sample    = in_data && !in_tag_q.first && !in_tag_q.last;
  assign is_abort     = in_valid_q && in_tag_q.kind == SlotAbort;
  assign is_sweep_end = in_valid_q && in_tag_q.kind == SlotSweepEnd;
  assign in_beam      = in_tag_q.beam;
  assign in_idx       = in_tag_q.n[IdxW-1:0];

  // DESCRIPTOR QUEUE
  logic                  desc_ready;
  logic                  desc_held;
  logic                  desc_pop;
  logic      [DescW-1:0] desc_head_raw;
  rec_desc_t             desc_head;
  logic      [      1:0] desc_count;
  logic      [NBEAM-1:0] unit_open;
  logic      [NBEAM-1:0] unit_complete;
  logic                  last_beam_end;

  assign last_beam_end = is_end && in_beam == BeamW'(NBEAM - 1) && unit_complete[NBEAM-1];
  assign desc_pop      = desc_held && (last_beam_end || is_abort);
  assign desc_head     = rec_desc_t'(desc_head_raw);

  npa_fifo #(
      .WIDTH(DescW),
      .DEPTH(2)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready),
      .in_data_i  (desc_i),
      .out_valid_o(desc_held),
      .out_ready_i(desc_pop),
      .out_data_o (desc_head_raw),
      .count_o    (desc_count)
  );

  // BEAM ENGINES
  logic [NBEAM-1:0]                       unit_last_sample;
  logic [NBEAM-1:0]                       unit_take;
  logic [NBEAM-1:0]                       res_valid;
  logic [NBEAM-1:0]                       res_abort;
  logic [NBEAM-1:0]                       res_trunc;
  logic [NBEAM-1:0]                       res_ovr;
  logic [NBEAM-1:0]                       res_clamp;
  logic [NBEAM-1:0][  LawW-1:0]           res_law;
  logic [NBEAM-1:0][      15:0]           res_entry;
  logic [NBEAM-1:0][  LenW-1:0]           res_len;
  logic [NBEAM-1:0][ Ngate-1:0]           res_open;
  logic [NBEAM-1:0][ Ngate-1:0]           res_crossed;
  logic [NBEAM-1:0][ Ngate-1:0]           res_cross_first;
  logic [NBEAM-1:0][ Ngate-1:0][IdxW-1:0] res_cross_idx;
  logic [NBEAM-1:0][ Ngate-1:0][  EnvW:0] res_cross_num;
  logic [NBEAM-1:0][ Ngate-1:0][EnvW-1:0] res_cross_den;
  logic [NBEAM-1:0][ Ngate-1:0][EnvW-1:0] res_peak_e;
  logic [NBEAM-1:0][ Ngate-1:0][IdxW-1:0] res_peak_idx;
  logic [NBEAM-1:0][ Ngate-1:0]           res_fit_valid;
  logic [NBEAM-1:0][ Ngate-1:0][IdxW-1:0] res_fit_idx;
  logic [NBEAM-1:0][ Ngate-1:0][EnvW-1:0] res_fit_a;
  logic [NBEAM-1:0][ Ngate-1:0][EnvW-1:0] res_fit_b;
  logic [NBEAM-1:0][ Ngate-1:0][EnvW-1:0] res_fit_e;
  logic [NBEAM-1:0][CountW-1:0]           res_max_count;
  logic [NBEAM-1:0][  Nmax-1:0][EnvW-1:0] res_max_e;
  logic [NBEAM-1:0][  Nmax-1:0][IdxW-1:0] res_max_idx;

  for (genvar b = 0; b < NBEAM; b++) begin : g_beam
    logic beam_match;

    assign beam_match = in_beam == BeamW'(b);

    npa_gate_unit #(
        .IDX_W(IdxW),
        .LEN_W(LenW)
    ) u_unit (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (is_start && beam_match),
        .sample_i         (is_sample && beam_match),
        .end_i            (is_end && beam_match),
        .abort_i          (is_abort),
        .idx_i            (in_idx),
        .gained_i         (in_gained_q),
        .ungained_i       (in_ungained_q),
        .trunc_i          (in_trunc_q),
        .ovr_i            (in_tag_q.ovr),
        .clamp_i          (in_tag_q.clamp),
        .cfg_i            (desc_head.gate[b]),
        .law_i            (desc_head.law[b]),
        .entry_i          (desc_head.entry),
        .rec_len_i        (rec_len_i),
        .open_o           (unit_open[b]),
        .complete_o       (unit_complete[b]),
        .last_sample_o    (unit_last_sample[b]),
        .res_valid_o      (res_valid[b]),
        .res_take_i       (unit_take[b]),
        .res_abort_o      (res_abort[b]),
        .res_trunc_o      (res_trunc[b]),
        .res_ovr_o        (res_ovr[b]),
        .res_clamp_o      (res_clamp[b]),
        .res_law_o        (res_law[b]),
        .res_entry_o      (res_entry[b]),
        .res_len_o        (res_len[b]),
        .res_open_o       (res_open[b]),
        .res_crossed_o    (res_crossed[b]),
        .res_cross_first_o(res_cross_first[b]),
        .res_cross_idx_o  (res_cross_idx[b]),
        .res_cross_num_o  (res_cross_num[b]),
        .res_cross_den_o  (res_cross_den[b]),
        .res_peak_e_o     (res_peak_e[b]),
        .res_peak_idx_o   (res_peak_idx[b]),
        .res_fit_valid_o  (res_fit_valid[b]),
        .res_fit_idx_o    (res_fit_idx[b]),
        .res_fit_a_o      (res_fit_a[b]),
        .res_fit_b_o      (res_fit_b[b]),
        .res_fit_e_o      (res_fit_e[b]),
        .res_max_count_o  (res_max_count[b]),
        .res_max_e_o      (res_max_e[b]),
        .res_max_idx_o    (res_max_idx[b])
    );
  end

  // RESULT ORDER
  // Each entry names the beams whose results are due, in beam order, and whether a sweep ends
  // after them, so sweep-end events keep their place behind earlier results.
  logic                            order_push;
  logic [              OrderW-1:0] order_in;
  logic                            order_ready;
  logic                            order_valid;
  logic                            order_pop;
  logic [              OrderW-1:0] order_head;
  logic [               NBEAM-1:0] order_mask;
  logic                            order_sweep;
  logic [               NBEAM-1:0] end_mask;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic                            end_sweep;

  assign end_mask  = NBEAM'(1) << in_beam;

  assign end_sweep = last_beam_end && desc_held && desc_head.sweep_last;

  always_comb begin
    order_push = 1'b0;
    order_in   = '0;
    if (is_end && |(end_mask & unit_open)) begin
      order_push = 1'b1;
      order_in   = {end_sweep, end_mask};
    end else if (is_abort && |unit_open) begin
      order_push = 1'b1;
      order_in   = {desc_held && desc_head.sweep_last, unit_open};
    end else if (is_sweep_end) begin
      order_push = 1'b1;
      order_in   = {1'b1, NBEAM'(0)};
    end
  end

  assign order_mask  = order_head[NBEAM-1:0];
  assign order_sweep = order_head[NBEAM];

  npa_fifo #(
      .WIDTH(OrderW),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // FORMATTER CONTROL
  fmt_state_e                          state_q;
  logic       [             NBEAM-1:0] mask_q;
  logic       [             BeamW-1:0] next_beam;
  logic       [             NBEAM-1:0] next_onehot;
  logic       [$clog2(CrossQuotW)-1:0] div_cnt_q;
  logic       [             BeatW-1:0] beat_q;
  logic                                drop_q;
  logic                                sweep_end_q;
  logic                                gate_drop_q;
  logic                                fifo_push;
  logic                                fifo_ready;
  logic       [        FifoCountW-1:0] fifo_count;
  logic                                select_load;

  always_comb begin
    next_beam   = '0;
    next_onehot = '0;
    for (int b = NBEAM - 1; b >= 0; b--) begin
      if (mask_q[b]) begin
        next_beam = BeamW'(b);
        next_onehot = '0;
        next_onehot[b] = 1'b1;
      end
    end
  end

  assign select_load = state_q == FmtSelect && mask_q != '0;
  assign order_pop   = state_q == FmtSelect && mask_q == '0;
  assign unit_take   = select_load ? next_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FmtIdle;
      mask_q      <= '0;
      div_cnt_q   <= '0;
      beat_q      <= '0;
      drop_q      <= 1'b0;
      sweep_end_q <= 1'b0;
      gate_drop_q <= 1'b0;
    end else begin
      sweep_end_q <= order_pop && order_sweep;
      gate_drop_q <= 1'b0;
      case (state_q)
        FmtIdle: begin
          if (order_valid) begin
            mask_q  <= order_mask;
            state_q <= FmtSelect;
          end
        end
        FmtSelect: begin
          if (mask_q != '0) begin
            mask_q  <= mask_q & ~next_onehot;
            state_q <= FmtPrep1;
          end else begin
            state_q <= FmtIdle;
          end
        end
        FmtPrep1: state_q <= FmtPrep2;
        FmtPrep2: state_q <= FmtPrep3;
        FmtPrep3: begin
          div_cnt_q <= '0;
          state_q   <= FmtDiv;
        end
        FmtDiv: begin
          div_cnt_q <= div_cnt_q + 1'b1;
          if (div_cnt_q == ($clog2(CrossQuotW))'(CrossQuotW - 1)) begin
            state_q <= FmtFinal;
          end
        end
        FmtFinal: begin
          beat_q      <= '0;
          drop_q      <= fifo_count > FifoCountW'(FifoRoomMax);
          gate_drop_q <= fifo_count > FifoCountW'(FifoRoomMax);
          state_q     <= FmtWrite;
        end
        FmtWrite: begin
          beat_q <= beat_q + 1'b1;
          if (beat_q == BeatW'(GateBeats - 1)) begin
            state_q <= FmtSelect;
          end
        end
        default:  state_q <= FmtIdle;
      endcase
    end
  end

  // RESULT LOAD
  logic [ BeamW-1:0]           w_beam_q;
  logic                        w_abort_q;
  logic                        w_trunc_q;
  logic                        w_ovr_q;
  logic                        w_clamp_q;
  logic [  LawW-1:0]           w_law_q;
  logic [      15:0]           w_entry_q;
  logic [  LenW-1:0]           w_len_q;
  logic [ Ngate-1:0]           w_open_q;
  logic [ Ngate-1:0]           w_crossed_q;
  logic [ Ngate-1:0]           w_cross_first_q;
  logic [ Ngate-1:0][IdxW-1:0] w_cross_idx_q;
  logic [ Ngate-1:0][  EnvW:0] w_cross_num_q;
  logic [ Ngate-1:0][EnvW-1:0] w_cross_den_q;
  logic [ Ngate-1:0][EnvW-1:0] w_peak_e_q;
  logic [ Ngate-1:0][IdxW-1:0] w_peak_idx_q;
  logic [ Ngate-1:0]           w_fit_valid_q;
  logic [ Ngate-1:0][IdxW-1:0] w_fit_idx_q;
  logic [ Ngate-1:0][EnvW-1:0] w_fit_a_q;
  logic [ Ngate-1:0][EnvW-1:0] w_fit_b_q;
  logic [ Ngate-1:0][EnvW-1:0] w_fit_e_q;
  logic [CountW-1:0]           w_max_count_q;
  logic [  Nmax-1:0][EnvW-1:0] w_max_e_q;
  logic [  Nmax-1:0][IdxW-1:0] w_max_idx_q;

  always_ff @(posedge clk_i) begin
    if (select_load) begin
      w_beam_q <= next_beam;
    end
    for (int b = 0; b < NBEAM; b++) begin
      if (select_load && next_onehot[b]) begin
        w_abort_q <= res_abort[b];
        w_trunc_q <= res_trunc[b];
        w_ovr_q <= res_ovr[b];
        w_clamp_q <= res_clamp[b];
        w_law_q <= res_law[b];
        w_entry_q <= res_entry[b];
        w_len_q <= res_len[b];
        w_open_q <= res_open[b];
        w_crossed_q <= res_crossed[b];
        w_cross_first_q <= res_cross_first[b];
        w_cross_idx_q <= res_cross_idx[b];
        w_cross_num_q <= res_cross_num[b];
        w_cross_den_q <= res_cross_den[b];
        w_peak_e_q <= res_peak_e[b];
        w_peak_idx_q <= res_peak_idx[b];
        w_fit_valid_q <= res_fit_valid[b];
        w_fit_idx_q <= res_fit_idx[b];
        w_fit_a_q <= res_fit_a[b];
        w_fit_b_q <= res_fit_b[b];
        w_fit_e_q <= res_fit_e[b];
        w_max_count_q <= res_max_count[b];
        w_max_e_q <= res_max_e[b];
        w_max_idx_q <= res_max_idx[b];
      end
    end
  end

  // FIT, DIVISION AND FIELDS PER GATE
  logic [Ngate-1:0][  AmpW-1:0] f_amp_q;
  logic [Ngate-1:0][Pos16W-1:0] f_pos_q;
  logic [Ngate-1:0][Pos16W-1:0] f_cross_q;
  logic [ Nmax-1:0][  AmpW-1:0] f_max_amp_q;
  logic [ Nmax-1:0][  IdxW-1:0] f_max_idx_q;

  for (genvar g = 0; g < Ngate; g++) begin : g_field
    logic signed [        EnvW:0] fit_diff_q;  // e - a
    logic signed [      EnvW+1:0] fit_ba_q;  // 2b - a
    logic        [      EnvW-1:0] fit_abs_q;
    logic                         fit_neg_q;
    logic        [        EnvW:0] fit_s_q;  // 2b - a - e
    logic        [      DivW-1:0] fit_num;
    logic        [      DivW-1:0] fit_den;
    logic        [      DivW-1:0] cross_num;
    logic        [      DivW-1:0] cross_den;
    logic                         fit_start;
    logic                         cross_start;
    logic                         fit_busy;
    logic                         cross_busy;
    logic        [     QuotW-1:0] fit_quot;
    logic        [CrossQuotW-1:0] cross_quot;
    logic        [    Pos16W-1:0] centre16;
    logic        [    Pos16W-1:0] quot_wide;
    logic        [    Pos16W-1:0] before16_q;  // 16 (n - 1) of the crossing sample n

    // q = floor((32|e-a| + den) / (2 den)) with den = 2(2b-a-e), taken as (16|e-a| + s) / (2s)
    always_ff @(posedge clk_i) begin
      if (state_q == FmtPrep1) begin
        before16_q <= Pos16W'({w_cross_idx_q[g] - 1'b1, FracW'(0)});
        fit_diff_q <= $signed({1'b0, w_fit_e_q[g]}) - $signed({1'b0, w_fit_a_q[g]});
        fit_ba_q   <= $signed({1'b0, w_fit_b_q[g], 1'b0}) - $signed({2'b0, w_fit_a_q[g]});
      end
      if (state_q == FmtPrep2) begin
        fit_abs_q <= fit_diff_q[EnvW] ? EnvW'(-fit_diff_q) : EnvW'(fit_diff_q);
        fit_neg_q <= fit_diff_q[EnvW];
        fit_s_q   <= (EnvW + 1)'(fit_ba_q - $signed({2'b0, w_fit_e_q[g]}));
      end
    end

    assign fit_num = DivW'({fit_abs_q, FracW'(0)}) + DivW'(fit_s_q);
    assign fit_den = DivW'({fit_s_q, 1'b0});
    assign cross_num = DivW'({w_cross_num_q[g], FracW'(0)});
    assign cross_den = DivW'(w_cross_den_q[g]);
    assign fit_start = state_q == FmtPrep3 && w_open_q[g] && w_fit_valid_q[g];
    assign cross_start = state_q == FmtPrep3 && w_open_q[g] && w_crossed_q[g] &&
                         !w_cross_first_q[g];

    npa_gate_div #(
        .WIDTH (DivW),
        .QUOT_W(QuotW)
    ) u_fit_div (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .start_i(fit_start),
        .num_i  (fit_num),
        .den_i  (fit_den),
        .busy_o (fit_busy),
        .quot_o (fit_quot)
    );

    npa_gate_div #(
        .WIDTH (DivW),
        .QUOT_W(CrossQuotW)
    ) u_cross_div (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .start_i(cross_start),
        .num_i  (cross_num),
        .den_i  (cross_den),
        .busy_o (cross_busy),
        .quot_o (cross_quot)
    );

    assign centre16  = Pos16W'({w_fit_idx_q[g], FracW'(0)});
    assign quot_wide = Pos16W'(fit_quot);

    always_ff @(posedge clk_i) begin
      if (state_q == FmtFinal) begin
        f_amp_q[g] <= w_open_q[g] ? amp16(w_peak_e_q[g]) : '0;

        if (!w_open_q[g]) begin
          f_pos_q[g] <= '0;
        end else if (w_fit_valid_q[g]) begin
          f_pos_q[g] <= fit_neg_q ? centre16 - quot_wide : centre16 + quot_wide;
        end else begin
          f_pos_q[g] <= Pos16W'({w_peak_idx_q[g], FracW'(0)});
        end

        if (!w_open_q[g] || !w_crossed_q[g]) begin
          f_cross_q[g] <= '0;
        end else if (w_cross_first_q[g]) begin
          f_cross_q[g] <= Pos16W'({w_cross_idx_q[g], FracW'(0)});
        end else begin
          f_cross_q[g] <= before16_q + Pos16W'(cross_quot);
        end
      end
    end

    `NPA_ASSERT(a_div_done, state_q == FmtFinal |-> !fit_busy && !cross_busy)
    `NPA_ASSERT(a_fit_quot_range,
                state_q == FmtFinal && w_open_q[g] && w_fit_valid_q[g] |-> fit_quot <= QuotW'(8))
  end

  for (genvar k = 0; k < Nmax; k++) begin : g_max_field
    always_ff @(posedge clk_i) begin
      if (state_q == FmtFinal) begin
        f_max_amp_q[k] <= CountW'(k) < w_max_count_q ? amp16(w_max_e_q[k]) : '0;
        f_max_idx_q[k] <= CountW'(k) < w_max_count_q ? w_max_idx_q[k] : '0;
      end
    end
  end

  // BEATS
  logic   [AxisDw-1:0] beat_data;
  tuser_t              beat_user;
  logic   [ FifoW-1:0] fifo_in;
  logic   [ FifoW-1:0] fifo_out;

  always_comb begin
    beat_data = '0;
    case (beat_q)
      BeatW'(0): begin
        beat_data[7:0]   = w_law_q;
        beat_data[10:8]  = w_beam_q;
        beat_data[31:16] = w_entry_q;
        beat_data[32]    = w_trunc_q;
        beat_data[33]    = w_abort_q;
        beat_data[34]    = w_ovr_q;
        beat_data[35]    = w_clamp_q;
        beat_data[38:36] = w_max_count_q;
        beat_data[63:48] = 16'(w_len_q);
      end
      BeatW'(1), BeatW'(2), BeatW'(3), BeatW'(4): begin
        for (int g = 0; g < Ngate; g++) begin
          if (beat_q == BeatW'(g + 1)) begin
            beat_data[15:0]  = f_amp_q[g];
            beat_data[35:16] = f_pos_q[g];
            beat_data[55:36] = f_cross_q[g];
            beat_data[56]    = w_open_q[g];
            beat_data[57]    = w_open_q[g] && w_crossed_q[g];
            beat_data[58]    = w_open_q[g] && w_fit_valid_q[g];
          end
        end
      end
      BeatW'(5): begin
        for (int g = 0; g < Ngate; g++) begin
          beat_data[16*g+:16] = w_open_q[g] ? 16'(w_peak_idx_q[g]) : '0;
        end
      end
      default: begin
        for (int k = 0; k < 2; k++) begin
          beat_data[32*k+:16]    = f_max_amp_q[2*beat_q[0]+k];
          beat_data[32*k+16+:16] = 16'(f_max_idx_q[2*beat_q[0]+k]);
        end
      end
    endcase
  end

  always_comb begin
    beat_user       = '0;
    beat_user.law   = w_law_q;
    beat_user.beam  = w_beam_q;
    beat_user.start = beat_q == '0;
    beat_user.trunc = w_trunc_q || w_abort_q;
  end

  assign fifo_push = state_q == FmtWrite && !drop_q;
  assign fifo_in   = {beat_q == BeatW'(GateBeats - 1), beat_user, beat_data};

  // GATE FIFO
  npa_fifo #(
      .WIDTH(FifoW),
      .DEPTH(GateFifoDepth)
  ) u_gate_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(m_gate_tvalid_o),
      .out_ready_i(m_gate_tready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign m_gate_tlast_o = fifo_out[FifoW-1];
  assign m_gate_tuser_o = fifo_out[AxisDw+:TuserW];
  assign m_gate_tdata_o = fifo_out[AxisDw-1:0];

  // STATUS
  assign idle_o = !desc_held && !in_valid_q && !order_valid && state_q == FmtIdle &&
                  unit_open == '0 && res_valid == '0;
  assign ev_gate_drop_o = gate_drop_q;
  assign ev_sweep_end_o = sweep_end_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_nbeam_param, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT(a_desc_room, desc_valid_i |-> desc_ready)
  `NPA_ASSERT(a_desc_for_start, is_start |-> desc_held)
  `NPA_ASSERT(a_beam_range, in_data |-> 32'(in_beam) < NBEAM)
  `NPA_ASSERT(a_order_room, order_push |-> order_ready)
  `NPA_ASSERT(a_order_bound, order_count <= ($clog2(OrderDepth + 1))'(NBEAM + 1))
  `NPA_ASSERT(a_desc_bound, desc_count != 2'd0 |-> desc_held)
  `NPA_ASSERT(a_fifo_room, fifo_push |-> fifo_ready)
  `NPA_ASSERT(a_take_ready, select_load |-> (res_valid & next_onehot) != '0)
  `NPA_ASSERT(a_write_run,
              state_q == FmtWrite && beat_q != BeatW'(GateBeats - 1) |=> state_q == FmtWrite)
  `NPA_ASSERT_KNOWN(a_tvalid_known, m_gate_tvalid_o)
  `NPA_ASSERT_KNOWN(a_idle_known, idle_o)
  `NPA_ASSERT_KNOWN(a_events_known, {ev_gate_drop_o, ev_sweep_end_o})
  `NPA_ASSERT(a_beat_known, m_gate_tvalid_o |-> !$isunknown({m_gate_tdata_o, m_gate_tuser_o,
                                                             m_gate_tlast_o}))
  `NPA_COVER(c_drop, ev_gate_drop_o)
  `NPA_COVER(c_sweep_end, ev_sweep_end_o)
  `NPA_COVER(c_abort_result, fifo_push && beat_q == '0 && w_abort_q)

`ifndef SYNTHESIS
  // POSTING BOUND
  // Every beam times its record from the n = L-1 item to the first beat written or dropped.
  for (genvar b = 0; b < NBEAM; b++) begin : g_post_timer
    logic [8:0] wait_q;
    logic       run_q;
    logic       posted;

    assign posted = state_q == FmtWrite && beat_q == '0 && w_beam_q == BeamW'(b);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q  <= 1'b0;
        wait_q <= '0;
      end else if (unit_last_sample[b]) begin
        run_q  <= 1'b1;
        wait_q <= '0;
      end else if (posted) begin
        run_q <= 1'b0;
      end else if (run_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    `NPA_ASSERT(a_post_bound, run_q |-> wait_q < 9'(PostLimit))
  end
`endif

endmodule
