// Image stream checker for held beats, frame framing, closing beats and frame accounting.
`include "npa_assert.svh"

module npa_tfm_img_check
  import npa_tfm_pkg::*;
#(
    parameter int unsigned FRAME_BEATS = 0  // beats of every whole frame, 0 for any
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [AxisDw-1:0] m_img_tdata_o,
    input tuser_t            m_img_tuser_o,
    input logic              m_img_tlast_o,
    input logic              m_img_tvalid_o,
    input logic              m_img_tready_i,
    input logic              frame_abort_i,
    input logic              ev_frame_end_o,
    input logic              ev_drop_o,
    input logic              empty_o,
    input logic              beat_push,   // a pixel beat enters the FIFO
    input pixel_tag_t        pixel_tag_q  // tag of the beat's last pixel
);

  localparam int unsigned OpenW = $clog2(OutFifoDepth + 2) + 1;
  localparam int unsigned BeatW = 9;

  logic take;

  assign take = m_img_tvalid_o && m_img_tready_i;

  // HELD BEAT
  logic              held_q;
  logic [AxisDw-1:0] tdata_q;
  tuser_t            tuser_q;
  logic              tlast_q;
  logic              same_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      tdata_q <= '0;
      tuser_q <= '0;
      tlast_q <= 1'b0;
    end else begin
      held_q  <= m_img_tvalid_o && !m_img_tready_i;
      tdata_q <= m_img_tdata_o;
      tuser_q <= m_img_tuser_o;
      tlast_q <= m_img_tlast_o;
    end
  end

  assign same_beat = m_img_tdata_o === tdata_q && m_img_tuser_o === tuser_q
      && m_img_tlast_o === tlast_q;

  // FRAME ON THE STREAM
  logic             in_frame_q;  // a frame start was taken and its TLAST not yet
  logic [BeatW-1:0] beat_q;  // beats of the open frame taken so far
  logic [OpenW-1:0] open_q;  // frames ended inside the unit and not yet closed on the stream

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      beat_q     <= '0;
      open_q     <= '0;
    end else begin
      if (take) begin
        in_frame_q <= !m_img_tlast_o;
        beat_q     <= m_img_tlast_o ? '0 : beat_q + 1'b1;
      end
      open_q <= open_q + OpenW'(ev_frame_end_o) - OpenW'(take && m_img_tlast_o);
    end
  end

  // DROP OR CLOSE
  // A frame cut short before any of its beats is written is dropped, else it is closed. An
  // abort that arrives in the cycle after the frame's last beat was written, or one later,
  // leaves the frame whole.
  logic       written_q;
  logic [1:0] finished_q;
  logic       abort_q;
  logic       abort_written_q;
  logic       abort_whole_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q       <= 1'b0;
      finished_q      <= '0;
      abort_q         <= 1'b0;
      abort_written_q <= 1'b0;
      abort_whole_q   <= 1'b0;
    end else begin
      finished_q      <= {finished_q[0], beat_push && pixel_tag_q.grid_end};
      abort_q         <= frame_abort_i;
      abort_written_q <= written_q;
      abort_whole_q   <= |finished_q;
      if (frame_abort_i) begin
        written_q <= 1'b0;
      end else if (beat_push) begin
        written_q <= !pixel_tag_q.grid_end;
      end
    end
  end

  // PROPERTIES
  logic start_ok;
  logic closing_ok;
  logic flags_ok;
  logic count_ok;
  logic shape_ok;

  assign start_ok   = m_img_tuser_o.frame_start == !in_frame_q;
  assign closing_ok = !m_img_tuser_o.truncated
      || (m_img_tlast_o && m_img_tdata_o == '0 && !m_img_tuser_o.frame_start);
  assign flags_ok   = m_img_tlast_o || (!m_img_tuser_o.truncated && !m_img_tuser_o.overrange);
  assign count_ok   = !(take && m_img_tlast_o) || open_q != '0 || ev_frame_end_o;
  assign shape_ok   = FRAME_BEATS == 0 || (32'(beat_q) < FRAME_BEATS
      && (m_img_tuser_o.truncated || m_img_tlast_o == (32'(beat_q) == FRAME_BEATS - 1)));

`ifdef FORMAL
  always_comb begin
    img_reset_quiet : assert (rst_ni || !m_img_tvalid_o);
    if (rst_ni) begin
      img_hold : assert (!held_q || (m_img_tvalid_o && same_beat));
      img_start : assert (!m_img_tvalid_o || start_ok);
      img_closing : assert (!m_img_tvalid_o || closing_ok);
      img_flags : assert (!m_img_tvalid_o || flags_ok);
      img_last_count : assert (count_ok);
      img_drained : assert (!empty_o || m_img_tvalid_o || open_q == '0);
      img_shape : assert (!m_img_tvalid_o || shape_ok);
      img_drop_close : assert (!abort_q || abort_whole_q || (ev_drop_o == !abort_written_q
                                                             && ev_frame_end_o == abort_written_q));
      img_whole : assert (!abort_q || !abort_whole_q || (!ev_drop_o && !ev_frame_end_o));
      img_drop_only : assert (!ev_drop_o || abort_q);
`ifdef NPA_FORMAL_REACH
      img_reach_last : assert (!(take && m_img_tlast_o && !m_img_tuser_o.truncated));
`endif
`ifdef NPA_FORMAL_REACH_CLOSE
      img_reach_close : assert (!(take && m_img_tuser_o.truncated));
`endif
`ifdef NPA_FORMAL_REACH_WHOLE
      img_reach_whole : assert (!(abort_q && abort_whole_q));
`endif
    end
  end
`else
  `NPA_ASSERT(img_reset_quiet, !rst_ni |-> !m_img_tvalid_o, clk_i, 1'b1)
  `NPA_ASSERT(img_hold, held_q |-> m_img_tvalid_o && same_beat)
  `NPA_ASSERT(img_start, m_img_tvalid_o |-> start_ok)
  `NPA_ASSERT(img_closing, m_img_tvalid_o |-> closing_ok)
  `NPA_ASSERT(img_flags, m_img_tvalid_o |-> flags_ok)
  `NPA_ASSERT(img_last_count, count_ok)
  `NPA_ASSERT(img_drained, empty_o && !m_img_tvalid_o |-> open_q == '0)
  `NPA_ASSERT(img_shape, m_img_tvalid_o |-> shape_ok)
  `NPA_ASSERT(img_drop_close, abort_q && !abort_whole_q |-> ev_drop_o == !abort_written_q
              && ev_frame_end_o == abort_written_q)
  `NPA_ASSERT(img_whole, abort_q && abort_whole_q |-> !ev_drop_o && !ev_frame_end_o)
  `NPA_ASSERT(img_drop_only, ev_drop_o |-> abort_q)
`endif

endmodule
