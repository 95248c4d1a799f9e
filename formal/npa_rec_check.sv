// Record framing and descriptor order checker at the ports of the echo processing unit.
`include "npa_assert.svh"

module npa_rec_check
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM = 4,
    parameter int unsigned PROGRESS_LAT = 4096,  // stream-ready cycles from a record's end to its account
    parameter int unsigned ENV_LAT = 255  // cycles from a queue pop at the input to the gate side
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input settings_t              settings_i,
    input logic                   desc_valid_i,
    input rec_desc_t              desc_i,
    input logic                   beam_valid_i,
    input slot_tag_t              beam_tag_i,
    input logic                   env_valid_o,
    input slot_tag_t              env_tag_o,
    input logic      [AxisDw-1:0] m_rec_tdata_o,
    input logic      [TuserW-1:0] m_rec_tuser_o,
    input logic                   m_rec_tlast_o,
    input logic                   m_rec_tvalid_o,
    input logic                   m_rec_tready_i,
    input logic                   ev_trunc_o,
    input logic                   ev_lost_o,
    input logic                   mark_i,          // follow the descriptor pushed in this cycle
    input logic      [ BeamW-1:0] mark_beam_i      // and its record of this beam, modulo NBEAM
);

  localparam int unsigned CountW = 16;
  localparam int unsigned AcctW = 18;  // records of one beam not yet accounted at the stream
  localparam int unsigned TallyW = 20;
  localparam int unsigned WaitW = $clog2(PROGRESS_LAT + 2);
  localparam int unsigned EnvAgeW = $clog2(ENV_LAT + 2);
  localparam int unsigned IdxW = (NBEAM > 1) ? $clog2(NBEAM) : 1;
  localparam logic [BeamW-1:0] LastBeam = BeamW'(NBEAM - 1);
  localparam logic [CountW-1:0] LostSat = '1;

  // INPUT EVENTS
  logic in_data;
  logic in_first;
  logic in_last;
  logic in_abort;
  logic in_end;
  logic in_pop;

  assign in_data  = beam_valid_i && beam_tag_i.kind == SlotData;
  assign in_first = in_data && beam_tag_i.first;
  assign in_last  = in_data && beam_tag_i.last;
  assign in_abort = beam_valid_i && beam_tag_i.kind == SlotAbort;
  assign in_end   = beam_valid_i && beam_tag_i.kind == SlotSweepEnd;
  assign in_pop   = in_abort || (in_last && beam_tag_i.beam == LastBeam);

  // STREAM BEATS
  tuser_t              user;
  logic                beat;
  logic                closing;
  logic   [ BeamW-1:0] out_beam;
  logic   [CountW-1:0] close_count;
  logic   [CountW-1:0] close_lost;
  logic                close_trunc;
  logic                close_abort;
  logic                close_ovr;
  logic                close_clamp;
  logic   [      15:0] close_entry;
  logic   [ AcctW-1:0] close_weight;

  assign user         = tuser_t'(m_rec_tuser_o);
  assign beat         = m_rec_tvalid_o && m_rec_tready_i;
  assign closing      = beat && m_rec_tlast_o;
  assign out_beam     = user.beam;
  assign close_count  = m_rec_tdata_o[15:0];
  assign close_lost   = m_rec_tdata_o[31:16];
  assign close_trunc  = m_rec_tdata_o[32];
  assign close_abort  = m_rec_tdata_o[33];
  assign close_ovr    = m_rec_tdata_o[34];
  assign close_clamp  = m_rec_tdata_o[35];
  assign close_entry  = m_rec_tdata_o[63:48];
  assign close_weight = AcctW'(close_lost) + 1'b1;

  // DESCRIPTOR QUEUE
  // The unit pops its queue where the tag leaves toward the gates, so a descriptor is held
  // from its push until the end item of the last beam or the abort marker leaves. The count
  // at the input tells which shot a slot belongs to.
  logic       env_pop;
  logic       env_end;
  logic [1:0] held_q;
  logic [1:0] in_held_q;

  assign env_pop = env_valid_o && (env_tag_o.kind == SlotAbort ||
                   (env_tag_o.kind == SlotData && env_tag_o.last && !env_tag_o.first &&
                    env_tag_o.beam == LastBeam));
  assign env_end = env_valid_o && env_tag_o.kind == SlotSweepEnd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      in_held_q <= '0;
    end else begin
      held_q    <= held_q + 2'(desc_valid_i) - 2'(env_pop);
      in_held_q <= in_held_q + 2'(desc_valid_i) - 2'(in_pop);
    end
  end

  // RECORDS PER BEAM
  // A record of a beam is accounted at the stream by its own closing beat or by the
  // LOST field of the next closing beat of that beam.
  logic [ AcctW-1:0] unacc_q   [NBEAM];
  logic [ NBEAM-1:0] sat_q;
  logic [ NBEAM-1:0] open_q;
  logic [CountW-1:0] beats_q   [NBEAM];
  logic [  LawW-1:0] law_q     [NBEAM];
  logic [ AcctW-1:0] acct_now  [NBEAM];
  logic [ NBEAM-1:0] first_now;

  for (genvar b = 0; b < NBEAM; b++) begin : g_beam_events
    assign first_now[b] = in_first && beam_tag_i.beam == BeamW'(b);
    assign acct_now[b]  = (closing && out_beam == BeamW'(b)) ? close_weight : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q  <= '0;
      open_q <= '0;
      for (int b = 0; b < NBEAM; b++) begin
        unacc_q[b] <= '0;
        beats_q[b] <= '0;
        law_q[b]   <= '0;
      end
    end else begin
      for (int b = 0; b < NBEAM; b++) begin
        unacc_q[b] <= unacc_q[b] + AcctW'(first_now[b]) - acct_now[b];
        if (beat && out_beam == BeamW'(b)) begin
          open_q[b]  <= !m_rec_tlast_o;
          beats_q[b] <= m_rec_tlast_o ? '0 : beats_q[b] + 1'b1;
          law_q[b]   <= user.law;
          if (m_rec_tlast_o && close_lost == LostSat) begin
            sat_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  // GLOBAL TALLIES
  // Lost and truncated records are counted by event pulses before their closing beats leave.
  logic [TallyW-1:0] lost_unreported_q;
  logic [TallyW-1:0] trunc_unreported_q;
  logic              lost_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_unreported_q  <= '0;
      trunc_unreported_q <= '0;
    end else begin
      lost_unreported_q <= lost_unreported_q + TallyW'(ev_lost_o)
                           - (closing ? TallyW'(close_lost) : '0);
      trunc_unreported_q <= trunc_unreported_q + TallyW'(ev_trunc_o)
                            - TallyW'(closing && close_trunc);
    end
  end

  assign lost_pending = lost_unreported_q != '0;

  // MARKED SHOT AND RECORD
  logic             m_track_q;
  logic [      1:0] m_ahead_q;
  logic [BeamW-1:0] m_beam_q;
  logic [ LawW-1:0] m_law_q;
  logic [     15:0] m_entry_q;
  logic             m_in_done_q;
  logic             m_entered_q;
  logic             m_ended_q;
  logic             m_aborted_q;
  logic             m_ovr_q;
  logic             m_clamp_q;
  logic [     14:0] m_len_q;
  logic [      4:0] m_decim_q;
  logic [AcctW-1:0] m_out_ahead_q;
  logic             m_out_done_q;
  logic [WaitW-1:0] m_wait_q;
  logic             m_current;
  logic             m_finished;
  logic             m_closing;
  logic             m_passed;
  logic [AcctW-1:0] m_out_ahead_at_entry;

  logic [ IdxW-1:0] m_idx;
  logic [ IdxW-1:0] out_idx;

  assign m_idx                = IdxW'(m_beam_q);
  assign out_idx              = IdxW'(out_beam);
  assign m_current            = m_track_q && m_ahead_q == '0 && !m_in_done_q;
  assign m_finished           = m_out_done_q || (m_in_done_q && !m_entered_q);
  assign m_passed             = closing && out_beam == m_beam_q && m_entered_q && !m_out_done_q;
  assign m_closing            = m_passed && !sat_q[m_idx] && m_out_ahead_q == AcctW'(close_lost);
  assign m_out_ahead_at_entry = unacc_q[m_idx] - acct_now[m_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_track_q     <= 1'b0;
      m_ahead_q     <= '0;
      m_beam_q      <= '0;
      m_law_q       <= '0;
      m_entry_q     <= '0;
      m_in_done_q   <= 1'b0;
      m_entered_q   <= 1'b0;
      m_ended_q     <= 1'b0;
      m_aborted_q   <= 1'b0;
      m_ovr_q       <= 1'b0;
      m_clamp_q     <= 1'b0;
      m_len_q       <= '0;
      m_decim_q     <= '0;
      m_out_ahead_q <= '0;
      m_out_done_q  <= 1'b0;
      m_wait_q      <= '0;
    end else if ((!m_track_q || m_finished) && desc_valid_i && mark_i) begin
      m_track_q    <= 1'b1;
      m_ahead_q    <= in_held_q - 2'(in_pop);
      m_beam_q     <= BeamW'(mark_beam_i % BeamW'(NBEAM));
      m_law_q      <= desc_i.law[mark_beam_i%BeamW'(NBEAM)];
      m_entry_q    <= desc_i.entry;
      m_in_done_q  <= 1'b0;
      m_entered_q  <= 1'b0;
      m_ended_q    <= 1'b0;
      m_aborted_q  <= 1'b0;
      m_out_done_q <= 1'b0;
      m_wait_q     <= '0;
    end else if (m_track_q) begin

      // Input side
      if (m_ahead_q != '0 && in_pop) begin
        m_ahead_q <= m_ahead_q - 1'b1;
      end
      if (m_current && in_pop) begin
        m_in_done_q <= 1'b1;
      end
      if (m_current && first_now[m_idx] && !m_entered_q) begin
        m_entered_q   <= 1'b1;
        m_len_q       <= settings_i.rec_len;
        m_decim_q     <= settings_i.decim;
        m_out_ahead_q <= m_out_ahead_at_entry;
      end
      if (m_current && m_entered_q && !m_ended_q) begin
        if (in_last && beam_tag_i.beam == m_beam_q) begin
          m_ended_q <= 1'b1;
          m_ovr_q   <= beam_tag_i.ovr;
          m_clamp_q <= beam_tag_i.clamp;
        end else if (in_abort) begin
          m_ended_q   <= 1'b1;
          m_aborted_q <= 1'b1;
        end
      end

      // Stream side
      if (m_passed) begin
        if (sat_q[m_idx] || m_out_ahead_q <= AcctW'(close_lost)) begin
          m_out_done_q <= 1'b1;
        end else begin
          m_out_ahead_q <= m_out_ahead_q - close_weight;
        end
      end
      if (m_ended_q && !m_out_done_q && m_rec_tready_i && m_wait_q != '1) begin
        m_wait_q <= m_wait_q + 1'b1;
      end
    end
  end

  // ITEMS TOWARD THE GATES
  logic [        7:0] env_pending_q;
  logic [        7:0] end_pending_q;
  logic [EnvAgeW-1:0] env_age_q;
  logic [EnvAgeW-1:0] end_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_pending_q <= '0;
      end_pending_q <= '0;
      env_age_q     <= '0;
      end_age_q     <= '0;
    end else begin
      env_pending_q <= env_pending_q + 8'(in_pop) - 8'(env_pop);
      end_pending_q <= end_pending_q + 8'(in_end) - 8'(env_end);
      if (env_pop || env_pending_q == '0) begin
        env_age_q <= '0;
      end else if (env_age_q != '1) begin
        env_age_q <= env_age_q + 1'b1;
      end
      if (env_end || end_pending_q == '0) begin
        end_age_q <= '0;
      end else if (end_age_q != '1) begin
        end_age_q <= end_age_q + 1'b1;
      end
    end
  end

  // PROPERTY TERMS
  logic [ AcctW-1:0] unacc_out;
  logic [CountW+4:0] count_times_decim;
  logic [CountW+4:0] count_less_times_decim;
  logic              count_whole;
  logic              count_beats;

  assign unacc_out = unacc_q[out_idx];
  assign count_times_decim = (CountW + 5)'(close_count) * (CountW + 5)'(m_decim_q);
  assign count_less_times_decim = count_times_decim - (CountW + 5)'(m_decim_q);
  assign count_whole = count_times_decim >= (CountW + 5)'(m_len_q) &&
                       count_less_times_decim < (CountW + 5)'(m_len_q);
  assign count_beats = (CountW + 1)'(beats_q[out_idx]) == ((CountW + 1)'(close_count) + 17'd3) >> 2;

  // Queue contract: a push never finds two descriptors held, a pop never finds none, every
  // data slot belongs to a held descriptor, and markers are not records.
  logic in_ok_overflow;
  logic in_ok_underflow;
  logic in_ok_owner;
  logic in_ok_marker;

  assign in_ok_overflow = !desc_valid_i || held_q != 2'd2 || env_pop;
  assign in_ok_underflow = (!in_pop || in_held_q != '0) && (!env_pop || held_q != '0);
  assign in_ok_owner = !in_data || in_held_q != '0;
  assign in_ok_marker    = !beam_valid_i || beam_tag_i.kind == SlotData ||
                           (!beam_tag_i.first && !beam_tag_i.last);

  // Framing of every beat
  logic rec_ok_beam;
  logic rec_ok_start;
  logic rec_ok_law;
  logic rec_ok_flags;
  logic rec_ok_count;
  logic rec_ok_invent;
  logic rec_ok_lost;
  logic rec_ok_trunc;

  assign rec_ok_beam = !beat || int'(out_beam) < NBEAM;
  assign rec_ok_start = !beat || int'(out_beam) >= NBEAM || user.start == !open_q[out_idx];
  assign rec_ok_law    = !beat || int'(out_beam) >= NBEAM || !open_q[out_idx] ||
                         user.law == law_q[out_idx];
  assign rec_ok_flags  = !beat || user.rsvd == '0 &&
                         (m_rec_tlast_o ? user.trunc == (close_trunc || close_abort) &&
                                          m_rec_tdata_o[47:36] == '0 : !user.trunc);
  assign rec_ok_count = !closing || int'(out_beam) >= NBEAM || count_beats;
  assign rec_ok_invent = !closing || int'(out_beam) >= NBEAM || sat_q[out_idx] ||
                         unacc_out >= close_weight;
  assign rec_ok_lost = !closing || lost_unreported_q + TallyW'(ev_lost_o) >= TallyW'(close_lost);
  assign rec_ok_trunc = !closing || !close_trunc || trunc_unreported_q + TallyW'(ev_trunc_o) != '0;

  // The marked record
  logic mark_ok_order;
  logic mark_ok_ended;
  logic mark_ok_abort;
  logic mark_ok_flags;
  logic mark_ok_whole;
  logic mark_ok_progress;

  assign mark_ok_order    = !m_closing || (user.law == m_law_q && close_entry == m_entry_q &&
                            (!open_q[m_idx] || law_q[m_idx] == m_law_q));
  assign mark_ok_ended = !m_closing || m_ended_q;
  assign mark_ok_abort = !m_closing || close_abort == m_aborted_q;
  assign mark_ok_flags    = !m_closing || (m_aborted_q ? !close_ovr && !close_clamp :
                                           close_ovr == m_ovr_q && close_clamp == m_clamp_q);
  assign mark_ok_whole = !m_closing || close_trunc || close_abort || count_whole;
  assign mark_ok_progress = !m_ended_q || m_out_done_q || lost_pending ||
                            m_wait_q < WaitW'(PROGRESS_LAT);

  // Toward the gates: one pop for every queue pop at the input and every sweep-end marker
  // forwarded, each within ENV_LAT cycles.
  logic env_ok_invent;
  logic env_ok_latency;
  logic env_ok_end;

  assign env_ok_invent  = !env_pop || env_pending_q != '0;
  assign env_ok_latency = env_age_q <= EnvAgeW'(ENV_LAT) && end_age_q <= EnvAgeW'(ENV_LAT);
  assign env_ok_end     = !env_end || end_pending_q != '0;

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef NPA_FORMAL_REACH_TRUNC
      rec_reach_trunc : assert (!(m_closing && close_trunc && !close_abort));
`elsif NPA_FORMAL_REACH_LOST
      rec_reach_lost : assert (!(m_passed && !m_closing && !sat_q[m_idx]));
`elsif NPA_FORMAL_REACH
      rec_reach : assert (!(m_closing && !close_abort && !close_trunc));
`else
`ifndef NPA_FORMAL_ACCOUNT
      desc_no_overflow : assert (in_ok_overflow);
      desc_no_underflow : assert (in_ok_underflow);
      desc_slot_owner : assert (in_ok_owner);
      desc_marker_shape : assert (in_ok_marker);
      rec_beam : assert (rec_ok_beam);
      rec_start_once : assert (rec_ok_start);
      rec_one_law : assert (rec_ok_law);
      rec_flags : assert (rec_ok_flags);
      rec_count_beats : assert (rec_ok_count);
      env_pop_once : assert (env_ok_invent);
      env_pop_latency : assert (env_ok_latency);
      env_end_forward : assert (env_ok_end);
`endif
`ifndef NPA_FORMAL_FRAME
      rec_no_invent : assert (rec_ok_invent);
      rec_lost_counted : assert (rec_ok_lost);
      rec_trunc_counted : assert (rec_ok_trunc);
      rec_mark_order : assert (mark_ok_order);
      rec_mark_ended : assert (mark_ok_ended);
      rec_mark_abort : assert (mark_ok_abort);
      rec_mark_flags : assert (mark_ok_flags);
      rec_mark_whole : assert (mark_ok_whole);
      rec_mark_progress : assert (mark_ok_progress);
`endif
`endif
    end
  end
`else
  `NPA_ASSERT(desc_no_overflow, in_ok_overflow)
  `NPA_ASSERT(desc_no_underflow, in_ok_underflow)
  `NPA_ASSERT(desc_slot_owner, in_ok_owner)
  `NPA_ASSERT(desc_marker_shape, in_ok_marker)
  `NPA_ASSERT(rec_beam, rec_ok_beam)
  `NPA_ASSERT(rec_start_once, rec_ok_start)
  `NPA_ASSERT(rec_one_law, rec_ok_law)
  `NPA_ASSERT(rec_flags, rec_ok_flags)
  `NPA_ASSERT(rec_count_beats, rec_ok_count)
  `NPA_ASSERT(rec_no_invent, rec_ok_invent)
  `NPA_ASSERT(rec_lost_counted, rec_ok_lost)
  `NPA_ASSERT(rec_trunc_counted, rec_ok_trunc)
  `NPA_ASSERT(rec_mark_order, mark_ok_order)
  `NPA_ASSERT(rec_mark_ended, mark_ok_ended)
  `NPA_ASSERT(rec_mark_abort, mark_ok_abort)
  `NPA_ASSERT(rec_mark_flags, mark_ok_flags)
  `NPA_ASSERT(rec_mark_whole, mark_ok_whole)
  `NPA_ASSERT(rec_mark_progress, mark_ok_progress)
  `NPA_ASSERT(env_pop_once, env_ok_invent)
  `NPA_ASSERT(env_pop_latency, env_ok_latency)
  `NPA_ASSERT(env_end_forward, env_ok_end)
`endif

endmodule
