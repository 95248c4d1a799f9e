// Pixel magnitude, output scaling, beat packing, output FIFO and image stream.
`include "npa_assert.svh"

module npa_tfm_out
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH = 64,

    localparam int unsigned AccW = acc_width(NCH)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [OutShiftW-1:0] out_shift_i,
    input  logic                       frame_ovr_i,
    input  logic                       proc_abort_i,
    input  logic                       frame_abort_i,
    input  logic                       in_valid_i,
    input  logic       [     AccW-1:0] in_i_i,
    input  logic       [     AccW-1:0] in_q_i,
    input  pixel_tag_t                 tag_i,
    input  logic                       issue_beat_i,
    output logic                       issue_ok_o,
    output logic       [   AxisDw-1:0] m_img_tdata_o,
    output tuser_t                     m_img_tuser_o,
    output logic                       m_img_tlast_o,
    output logic                       m_img_tvalid_o,
    input  logic                       m_img_tready_i,
    output logic                       done_o,
    output logic                       ev_frame_end_o,
    output logic                       ev_drop_o,
    output logic                       empty_o
);

  localparam int unsigned MagW = AccW;  // abs of an A-bit signed value
  localparam int unsigned LowW = MagW / 2;
  localparam int unsigned HighW = MagW - LowW;
  localparam int unsigned SquareW = 2 * MagW;
  localparam int unsigned PowerW = 2 * AccW;
  localparam int unsigned RootW = PowerW / 2;
  localparam int unsigned RoundW = RootW + 1;
  localparam int unsigned SlotW = $clog2(BeatPixels);
  localparam int unsigned Held = BeatPixels - 1;
  localparam int unsigned BeatW = 1 + TuserW + AxisDw;
  localparam int unsigned FifoCountW = $clog2(OutFifoDepth + 1);
  localparam int unsigned FlightW = FifoCountW + 1;
  localparam int unsigned KillW = $clog2(RootW + 2);
  localparam int unsigned PixelMax = (1 << PixelW) - 1;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(BeatPixels - 1);
  localparam logic [KillW-1:0] KillCycles = KillW'(RootW + 1);

  typedef struct packed {
    logic                tlast;
    tuser_t              tuser;
    logic [AxisDw-1:0]   tdata;
  } beat_t;

  // ABORT
  // Pixels already in the square-root pipeline cannot be recalled, so its output is ignored
  // for as many cycles as it holds pixels.
  logic             abort;
  logic [KillW-1:0] kill_q;
  logic             take;

  assign abort = proc_abort_i || frame_abort_i;
  assign take  = in_valid_i && !abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else if (abort) begin
      kill_q <= KillCycles;
    end else if (kill_q != '0) begin
      kill_q <= kill_q - 1'b1;
    end
  end

  // SQUARES
  // Each magnitude is split in halves so that no multiply is wider than 16 x 16.
  logic                   abs_valid_q;
  logic                   part_valid_q;
  logic                   square_valid_q;
  logic                   radicand_valid_q;
  pixel_tag_t             abs_tag_q;
  pixel_tag_t             part_tag_q;
  pixel_tag_t             square_tag_q;
  pixel_tag_t             radicand_tag_q;
  logic [MagW-1:0]        abs_q     [2];
  logic [2*HighW-1:0]     high_q    [2];
  logic [HighW+LowW-1:0]  cross_q   [2];
  logic [2*LowW-1:0]      low_q     [2];
  logic [SquareW-1:0]     square_q  [2];
  logic [PowerW-1:0]   radicand_q;
  logic signed [AccW-1:0] part_in   [2];

  assign part_in[0] = $signed(in_i_i);
  assign part_in[1] = $signed(in_q_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_valid_q      <= 1'b0;
      part_valid_q     <= 1'b0;
      square_valid_q   <= 1'b0;
      radicand_valid_q <= 1'b0;
    end else if (abort) begin
      abs_valid_q      <= 1'b0;
      part_valid_q     <= 1'b0;
      square_valid_q   <= 1'b0;
      radicand_valid_q <= 1'b0;
    end else begin
      abs_valid_q      <= take;
      part_valid_q     <= abs_valid_q;
      square_valid_q   <= part_valid_q;
      radicand_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    abs_tag_q      <= tag_i;
    part_tag_q     <= abs_tag_q;
    square_tag_q   <= part_tag_q;
    radicand_tag_q <= square_tag_q;
    for (int part = 0; part < 2; part++) begin
      abs_q[part]    <= part_in[part][AccW-1] ? MagW'(-part_in[part]) : MagW'(part_in[part]);
      high_q[part]   <= (2 * HighW)'(abs_q[part][MagW-1:LowW]) * (2 * HighW)'(abs_q[part][MagW-1:LowW]);
      cross_q[part]  <= (HighW + LowW)'(abs_q[part][MagW-1:LowW]) * (HighW + LowW)'(abs_q[part][LowW-1:0]);
      low_q[part]    <= (2 * LowW)'(abs_q[part][LowW-1:0]) * (2 * LowW)'(abs_q[part][LowW-1:0]);
      square_q[part] <= {high_q[part], low_q[part]} + (SquareW'(cross_q[part]) << (LowW + 1));
    end
    radicand_q <= PowerW'(square_q[0]) + PowerW'(square_q[1]);
  end

  // MAGNITUDE
  logic                 root_valid;
  logic [RootW-1:0]     root;
  pixel_tag_t           root_tag;

  npa_isqrt #(
      .IN_W  (PowerW),
      .SIDE_W($bits(pixel_tag_t))
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (radicand_valid_q && !abort),
      .radicand_i(radicand_q),
      .side_i    (radicand_tag_q),
      .valid_o   (root_valid),
      .root_o    (root),
      .side_o    (root_tag)
  );

  // SHIFT AND SATURATION
  logic              round_valid_q;
  logic              pixel_valid_q;
  pixel_tag_t        round_tag_q;
  pixel_tag_t        pixel_tag_q;
  logic [RoundW-1:0] rounded_q;
  logic [RoundW-1:0] round_add;
  logic [RoundW-1:0] shifted;
  logic [PixelW-1:0] pixel_q;

  assign round_add = (out_shift_i == '0) ? '0 : RoundW'(1) << (out_shift_i - 1'b1);
  assign shifted   = rounded_q >> out_shift_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
      pixel_valid_q <= 1'b0;
    end else if (abort) begin
      round_valid_q <= 1'b0;
      pixel_valid_q <= 1'b0;
    end else begin
      round_valid_q <= root_valid && kill_q == '0;
      pixel_valid_q <= round_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    round_tag_q <= root_tag;
    pixel_tag_q <= round_tag_q;
    rounded_q   <= RoundW'(root) + round_add;
    pixel_q     <= (shifted > RoundW'(PixelMax)) ? PixelW'(PixelMax) : shifted[PixelW-1:0];
  end

  // BEAT PACKING
  logic [SlotW-1:0]  slot_q;
  logic [PixelW-1:0] held_q[Held];
  tuser_t            beat_user_q;
  logic              beat_push;
  beat_t             beat;

  assign beat_push = pixel_valid_q && slot_q == LastSlot && !abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (abort) begin
      slot_q <= '0;
    end else if (pixel_valid_q) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pixel_valid_q && slot_q != LastSlot) begin
      held_q[slot_q] <= pixel_q;
    end
    if (pixel_valid_q && slot_q == '0) begin
      beat_user_q             <= '0;
      beat_user_q.frame_start <= pixel_tag_q.grid_start;
      beat_user_q.row_start   <= pixel_tag_q.row_start || pixel_tag_q.grid_start;
    end
  end

  always_comb begin
    beat = '0;
    beat.tlast = pixel_tag_q.grid_end;
    beat.tuser = beat_user_q;
    beat.tuser.overrange = pixel_tag_q.grid_end && frame_ovr_i;
    for (int pixel = 0; pixel < Held; pixel++) begin
      beat.tdata[pixel*PixelW+:PixelW] = held_q[pixel];
    end
    beat.tdata[Held*PixelW+:PixelW] = pixel_q;
  end

  logic unused_tag;
  assign unused_tag = ^{pixel_tag_q.first, pixel_tag_q.last};

  // CLOSING SLOT
  // An aborted frame with beats already queued gets a closing beat. It waits here until the
  // FIFO has room, which no new beat can take first because the slot counts against the credit.
  logic  closing_q;
  logic  written_q;
  logic  closing_push;
  logic  fifo_ready;
  logic  fifo_push;
  beat_t fifo_in;
  beat_t closing_beat;
  logic  done_q;
  logic  frame_end_q;
  logic  drop_q;
  logic  [1:0] finished_q;
  logic  complete;

  always_comb begin
    closing_beat = '0;
    closing_beat.tlast = 1'b1;
    closing_beat.tuser.truncated = 1'b1;
  end

  // An abort acted on in the cycle of the last beat's write or in the cycle after reaches this
  // unit one cycle later. The frame is whole by then, so it is neither closed nor dropped.
  assign complete     = |finished_q;
  assign closing_push = closing_q && fifo_ready && !beat_push;
  assign fifo_push    = beat_push || closing_push;
  assign fifo_in      = beat_push ? beat : closing_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q   <= 1'b0;
      written_q   <= 1'b0;
      done_q      <= 1'b0;
      frame_end_q <= 1'b0;
      drop_q      <= 1'b0;
      finished_q  <= '0;
    end else begin
      done_q      <= 1'b0;
      frame_end_q <= 1'b0;
      drop_q      <= 1'b0;
      finished_q  <= {finished_q[0], beat_push && beat.tlast};
      if (closing_push) begin
        closing_q <= 1'b0;
      end
      if (frame_abort_i && complete) begin
        written_q <= 1'b0;
      end else if (frame_abort_i) begin
        written_q   <= 1'b0;
        done_q      <= 1'b1;
        frame_end_q <= written_q;
        drop_q      <= !written_q;
        if (written_q) begin
          closing_q <= 1'b1;
        end
      end else if (beat_push) begin
        written_q   <= !beat.tlast;
        done_q      <= beat.tlast;
        frame_end_q <= beat.tlast;
      end
    end
  end

  assign done_o         = done_q;
  assign ev_frame_end_o = frame_end_q;
  assign ev_drop_o      = drop_q;

  // OUTPUT FIFO
  logic                  fifo_valid;
  beat_t                 fifo_out;
  logic [FifoCountW-1:0] fifo_count;

  npa_fifo #(
      .WIDTH  (BeatW),
      .DEPTH  (OutFifoDepth),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(m_img_tready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign m_img_tvalid_o = fifo_valid;
  assign m_img_tdata_o  = fifo_valid ? fifo_out.tdata : '0;
  assign m_img_tuser_o  = fifo_valid ? fifo_out.tuser : '0;
  assign m_img_tlast_o  = fifo_valid && fifo_out.tlast;
  assign empty_o        = fifo_count == '0 && !closing_q;

  // ISSUE CREDIT
  // Beats issued and not yet written, counted from the first pixel of each group.
  logic [FlightW-1:0] flight_q;
  logic [FlightW-1:0] committed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (abort) begin
      flight_q <= '0;
    end else if (issue_beat_i != beat_push) begin
      flight_q <= issue_beat_i ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  assign committed  = FlightW'(fifo_count) + flight_q + FlightW'(closing_q);
  assign issue_ok_o = committed < FlightW'(OutFifoDepth);

  // ASSERTIONS
  `NPA_ASSERT_INIT(out_param_a, HighW <= 16 && LowW <= 16 && PowerW <= 62)
  `NPA_ASSERT(fifo_room_a, fifo_push |-> fifo_ready)
  `NPA_ASSERT(beat_alone_a, !(beat_push && closing_q))
  `NPA_ASSERT(credit_bound_a, 32'(fifo_count) + 32'(flight_q) <= OutFifoDepth)
  `NPA_ASSERT(flight_count_a, beat_push |-> flight_q != '0 || issue_beat_i)
  `NPA_ASSERT(issue_credit_a, issue_beat_i |-> issue_ok_o)
  `NPA_ASSERT(quiet_after_abort_a, kill_q != '0 |-> !in_valid_i)
  `NPA_ASSERT(slot_alone_a, frame_abort_i && written_q |-> !closing_q)
  `NPA_ASSERT(complete_quiet_a, complete |-> !written_q && !in_valid_i)
  `NPA_ASSERT(beat_aligned_a, pixel_valid_q && pixel_tag_q.row_start |-> slot_q == '0)
  `NPA_ASSERT(in_known_a, in_valid_i |-> !$isunknown({in_i_i, in_q_i, tag_i}))
  `NPA_ASSERT(valid_hold_a, m_img_tvalid_o && !m_img_tready_i |=> m_img_tvalid_o)
  `NPA_ASSERT(data_hold_a, m_img_tvalid_o && !m_img_tready_i
              |=> $stable({m_img_tdata_o, m_img_tuser_o, m_img_tlast_o}))
  `NPA_ASSERT(last_quiet_a, !m_img_tvalid_o |-> !m_img_tlast_o)
  `NPA_ASSERT_KNOWN(tvalid_known_a, m_img_tvalid_o)
  `NPA_ASSERT_KNOWN(tlast_known_a, m_img_tlast_o)
  `NPA_ASSERT(tdata_known_a, m_img_tvalid_o |-> !$isunknown({m_img_tdata_o, m_img_tuser_o}))
  `NPA_ASSERT_KNOWN(issue_ok_known_a, issue_ok_o)
  `NPA_ASSERT_KNOWN(events_known_a, {done_o, ev_frame_end_o, ev_drop_o, empty_o})
  `NPA_COVER(closing_waits_c, closing_q && !fifo_ready)

endmodule
