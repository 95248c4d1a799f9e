// Gate result formatter, with the fit and crossing dividers, the gate FIFO and the gate stream.
`include "npa_assert.svh"

module npa_gate_format
  import npa_pkg::*;
  import npa_gate_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // RESULT ORDER
    input  logic             order_valid_i,
    input  logic [NBEAM-1:0] order_mask_i,
    input  logic             order_sweep_i,
    output logic             order_pop_o,

    // RESULT BUFFERS
    input  logic         [NBEAM-1:0] res_valid_i,
    input  gate_result_t [NBEAM-1:0] res_i,
    output logic         [NBEAM-1:0] res_take_o,

    // GATE STREAM
    output logic [AxisDw-1:0] m_gate_tdata_o,
    output logic [TuserW-1:0] m_gate_tuser_o,
    output logic              m_gate_tlast_o,
    output logic              m_gate_tvalid_o,
    input  logic              m_gate_tready_i,

    // STATUS AND EVENTS
    output logic             idle_o,
    output logic [NBEAM-1:0] posted_o,
    output logic             ev_gate_drop_o,
    output logic             ev_sweep_end_o
);

  localparam int unsigned FitQuotW = 7;  // fit quotient, 0 to 8 k
  localparam int unsigned CrossQuotW = 5;  // crossing quotient, 16 when E[n] equals 64 T
  localparam int unsigned DivSteps = (FitQuotW > CrossQuotW) ? FitQuotW : CrossQuotW;
  localparam int unsigned StepW = $clog2(DivSteps);
  localparam int unsigned FitDivW = EnvW + 8;  // 16 k |e - a| + s stays below 2^30
  localparam int unsigned CrossDivW = EnvW + 6;
  localparam int unsigned BeatW = $clog2(GateBeats);
  localparam int unsigned FifoW = AxisDw + TuserW + 1;
  localparam int unsigned FifoCountW = $clog2(GateFifoDepth + 1);
  localparam int unsigned FifoRoomMax = GateFifoDepth - GateBeats;
  localparam int unsigned FracW = 4;  // 1/16 sample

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

  // FORMATTER CONTROL
  fmt_state_e                  state_q;
  logic       [     NBEAM-1:0] mask_q;
  logic       [     BeamW-1:0] next_beam;
  logic       [     NBEAM-1:0] next_onehot;
  logic       [     StepW-1:0] step_q;
  logic       [     BeatW-1:0] beat_q;
  logic                        drop_q;
  logic                        sweep_end_q;
  logic                        gate_drop_q;
  logic                        select_load;
  logic                        fifo_push;
  logic                        fifo_ready;
  logic       [FifoCountW-1:0] fifo_count;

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
  assign order_pop_o = state_q == FmtSelect && mask_q == '0;
  assign res_take_o  = select_load ? next_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FmtIdle;
      mask_q      <= '0;
      step_q      <= '0;
      beat_q      <= '0;
      drop_q      <= 1'b0;
      sweep_end_q <= 1'b0;
      gate_drop_q <= 1'b0;
    end else begin
      sweep_end_q <= order_pop_o && order_sweep_i;
      gate_drop_q <= 1'b0;
      case (state_q)
        FmtIdle: begin
          if (order_valid_i) begin
            mask_q  <= order_mask_i;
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
          step_q  <= '0;
          state_q <= FmtDiv;
        end
        FmtDiv: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(DivSteps - 1)) begin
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
  logic         [BeamW-1:0] w_beam_q;
  gate_result_t             w_q;

  always_ff @(posedge clk_i) begin
    if (select_load) begin
      w_beam_q <= next_beam;
    end
    for (int b = 0; b < NBEAM; b++) begin
      if (select_load && next_onehot[b]) begin
        w_q <= res_i[b];
      end
    end
  end

  // FIT, DIVISION AND FIELDS PER GATE
  logic [Ngate-1:0][        15:0] f_amp_q;
  logic [Ngate-1:0][  Pos16W-1:0] f_pos_q;
  logic [Ngate-1:0][  Pos16W-1:0] f_cross_q;
  logic [ Nmax-1:0][        15:0] f_max_amp_q;
  logic [ Nmax-1:0][GateIdxW-1:0] f_max_idx_q;

  for (genvar g = 0; g < Ngate; g++) begin : g_field
    gate_meas_t                   meas;
    logic signed [        EnvW:0] fit_diff_q;  // e - a
    logic signed [      EnvW+1:0] fit_ba_q;  // 2b - a
    logic        [      EnvW-1:0] fit_abs_q;
    logic                         fit_neg_q;
    logic                         fit_flat_q;  // a = e, so the position is 16 c
    logic        [        EnvW:0] fit_s_q;  // 2b - a - e
    logic        [   FitDivW-1:0] fit_scaled;
    logic        [   FitDivW-1:0] fit_num;
    logic        [   FitDivW-1:0] fit_den;
    logic        [ CrossDivW-1:0] cross_num;
    logic        [ CrossDivW-1:0] cross_den;
    logic                         fit_start;
    logic                         cross_start;
    logic                         fit_busy;
    logic                         cross_busy;
    logic        [  FitQuotW-1:0] fit_quot;
    logic        [CrossQuotW-1:0] cross_quot;
    logic        [    Pos16W-1:0] centre16;
    logic        [    Pos16W-1:0] quot_wide;
    logic        [    Pos16W-1:0] before16_q;  // 16 (n - 1) of the crossing sample n

    assign meas = w_q.gate[g];

    // q = floor((32 k |e-a| + den) / (2 den)) with den = 2(2b-a-e), taken as (16 k |e-a| + s) / (2s)
    always_ff @(posedge clk_i) begin
      if (state_q == FmtPrep1) begin
        before16_q <= Pos16W'({meas.cross_idx - 1'b1, FracW'(0)});
        fit_diff_q <= $signed({1'b0, meas.fit_e}) - $signed({1'b0, meas.fit_a});
        fit_ba_q   <= $signed({1'b0, meas.fit_b, 1'b0}) - $signed({2'b0, meas.fit_a});
      end
      if (state_q == FmtPrep2) begin
        fit_abs_q  <= fit_diff_q[EnvW] ? EnvW'(-fit_diff_q) : EnvW'(fit_diff_q);
        fit_neg_q  <= fit_diff_q[EnvW];
        fit_flat_q <= fit_diff_q == '0;
        fit_s_q    <= (EnvW + 1)'(fit_ba_q - $signed({2'b0, meas.fit_e}));
      end
    end

    assign fit_scaled = FitDivW'({fit_abs_q, FracW'(0)}) << w_q.span_log2;
    assign fit_num = fit_scaled + FitDivW'(fit_s_q);
    assign fit_den = FitDivW'({fit_s_q, 1'b0});
    assign cross_num = CrossDivW'({meas.cross_num, FracW'(0)});
    assign cross_den = CrossDivW'(meas.cross_den);

    // With a = e the sign is zero, and a = b = e would give a zero divisor, so no division runs.
    assign fit_start = state_q == FmtPrep3 && meas.open && meas.fit_valid && !fit_flat_q;
    assign cross_start = state_q == FmtPrep3 && meas.open && meas.crossed && !meas.cross_first;

    npa_gate_div #(
        .WIDTH (FitDivW),
        .QUOT_W(FitQuotW)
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
        .WIDTH (CrossDivW),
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

    assign centre16  = Pos16W'({meas.fit_idx, FracW'(0)});
    assign quot_wide = Pos16W'(fit_quot);

    always_ff @(posedge clk_i) begin
      if (state_q == FmtFinal) begin
        f_amp_q[g] <= meas.open ? amp16(meas.peak_e) : '0;

        if (!meas.open) begin
          f_pos_q[g] <= '0;
        end else if (!meas.fit_found) begin
          f_pos_q[g] <= Pos16W'({meas.peak_idx, FracW'(0)});
        end else if (!meas.fit_valid || fit_flat_q) begin
          f_pos_q[g] <= centre16;
        end else begin
          f_pos_q[g] <= fit_neg_q ? centre16 - quot_wide : centre16 + quot_wide;
        end

        if (!meas.open || !meas.crossed) begin
          f_cross_q[g] <= '0;
        end else if (meas.cross_first) begin
          f_cross_q[g] <= Pos16W'({meas.cross_idx, FracW'(0)});
        end else begin
          f_cross_q[g] <= before16_q + Pos16W'(cross_quot);
        end
      end
    end

    `NPA_ASSERT(a_div_done, state_q == FmtFinal |-> !fit_busy && !cross_busy)
    `NPA_ASSERT(a_fit_quot_range,
                state_q == FmtFinal && meas.open && meas.fit_valid &&
                !fit_flat_q |-> (FitQuotW + 1)'(fit_quot) <= (FitQuotW + 1)'(8) << w_q.span_log2)
    `NPA_ASSERT(a_fit_centre_room,
                state_q == FmtFinal && meas.open && meas.fit_valid |->
                32'(meas.fit_idx) >= (32'd1 << w_q.span_log2))
    `NPA_ASSERT(a_cross_quot_range,
                state_q == FmtFinal && meas.open && meas.crossed &&
                !meas.cross_first |-> cross_quot <= CrossQuotW'(16))
  end

  for (genvar k = 0; k < Nmax; k++) begin : g_max_field
    always_ff @(posedge clk_i) begin
      if (state_q == FmtFinal) begin
        f_max_amp_q[k] <= MaxCountW'(k) < w_q.max_count ? amp16(w_q.max_e[k]) : '0;
        f_max_idx_q[k] <= MaxCountW'(k) < w_q.max_count ? w_q.max_idx[k] : '0;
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
        beat_data[7:0]   = w_q.law;
        beat_data[10:8]  = w_beam_q;
        beat_data[31:16] = w_q.entry;
        beat_data[32]    = w_q.trunc;
        beat_data[33]    = w_q.aborted;
        beat_data[34]    = w_q.ovr;
        beat_data[35]    = w_q.clamp;
        beat_data[38:36] = w_q.max_count;
        beat_data[63:48] = 16'(w_q.len);
      end
      BeatW'(1), BeatW'(2), BeatW'(3), BeatW'(4): begin
        for (int g = 0; g < Ngate; g++) begin
          if (beat_q == BeatW'(g + 1)) begin
            beat_data[15:0]  = f_amp_q[g];
            beat_data[35:16] = f_pos_q[g];
            beat_data[55:36] = f_cross_q[g];
            beat_data[56]    = w_q.gate[g].open;
            beat_data[57]    = w_q.gate[g].open && w_q.gate[g].crossed;
            beat_data[58]    = w_q.gate[g].open && w_q.gate[g].fit_valid;
          end
        end
      end
      BeatW'(5): begin
        for (int g = 0; g < Ngate; g++) begin
          beat_data[16*g+:16] = w_q.gate[g].open ? 16'(w_q.gate[g].peak_idx) : '0;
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
    beat_user.law   = w_q.law;
    beat_user.beam  = w_beam_q;
    beat_user.start = beat_q == '0;
    beat_user.trunc = w_q.trunc || w_q.aborted;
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

  // The FIFO's read data is unknown while it is empty, so tlast is gated to stay known.
  assign m_gate_tlast_o = m_gate_tvalid_o && fifo_out[FifoW-1];
  assign m_gate_tuser_o = fifo_out[AxisDw+:TuserW];
  assign m_gate_tdata_o = fifo_out[AxisDw-1:0];

  // STATUS
  assign idle_o         = state_q == FmtIdle;
  assign posted_o       = (state_q == FmtWrite && beat_q == '0) ? NBEAM'(1) << w_beam_q : '0;
  assign ev_gate_drop_o = gate_drop_q;
  assign ev_sweep_end_o = sweep_end_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_nbeam_param, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT(a_fifo_room, fifo_push |-> fifo_ready)
  `NPA_ASSERT(a_take_ready, select_load |-> (res_valid_i & next_onehot) != '0)
  `NPA_ASSERT(a_mask_known, state_q != FmtIdle |-> !$isunknown(mask_q))
  `NPA_ASSERT(a_write_run,
              state_q == FmtWrite && beat_q != BeatW'(GateBeats - 1) |=> state_q == FmtWrite)
  `NPA_ASSERT(a_tlast_last_beat,
              fifo_push |-> fifo_in[FifoW-1] == (beat_q == BeatW'(GateBeats - 1)))
  `NPA_ASSERT_KNOWN(a_tvalid_known, {m_gate_tvalid_o, m_gate_tlast_o})
  `NPA_ASSERT_KNOWN(a_events_known, {ev_gate_drop_o, ev_sweep_end_o})
  `NPA_ASSERT(a_beat_known, m_gate_tvalid_o |-> !$isunknown({m_gate_tdata_o, m_gate_tuser_o,
                                                             m_gate_tlast_o}))
  `NPA_COVER(c_drop, ev_gate_drop_o)
  `NPA_COVER(c_sweep_end, ev_sweep_end_o)
  `NPA_COVER(c_abort_result, fifo_push && beat_q == '0 && w_q.aborted)

endmodule
