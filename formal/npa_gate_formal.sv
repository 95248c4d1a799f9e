// Formal harness of the gate unit with a free but legal source of descriptors and envelope items.
module npa_gate_formal
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM          = 1,
    parameter int unsigned CLK_PER_SAMPLE = 2,
    parameter int unsigned MAX_LEN        = 16  // longest record in the proof, samples
) (
    input logic clk_i,
    input logic rst_ni,

    // SOURCE CHOICES
    input logic      [NBEAM-1:0] law_bit_i,
    input logic                  entry_bit_i,
    input logic                  sweep_last_i,
    input logic                  push_i,
    input logic                  issue_i,
    input logic                  abort_i,
    input logic                  sweep_end_i,
    input logic                  ovr_i,
    input logic                  clamp_i,
    input logic                  norm_i,
    input slot_tag_t             marker_tag_i,

    // SETTINGS AND DATA
    input logic      [$clog2(RecLenMax+1)-1:0]            rec_len_i,
    input logic      [                    1:0]            fit_span_log2_i,
    input gate_cfg_t [           MaxNbeam-1:0][Ngate-1:0] gate_i,
    input logic      [               EnvW-1:0]            env_gained_i,
    input logic      [               EnvW-1:0]            env_ungained_i,
    input logic                                           env_trunc_i,

    // STREAM AND MARK
    input logic m_gate_tready_i,
    input logic mark_i
);

  localparam int unsigned Roll = roll(CLK_PER_SAMPLE);
  localparam int unsigned LenW = $clog2(RecLenMax + 1);
  localparam int unsigned PosW = $clog2(MAX_LEN + 2);
  localparam int unsigned GapW = $clog2(CLK_PER_SAMPLE + 1);
  localparam logic [BeamW-1:0] LastBeam = BeamW'(NBEAM - 1);

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // SETTINGS
  // Settings change only by a commit on an idle pipeline, so they are held for the whole run.
  logic [LenW-1:0] rec_len_q;
  logic [     1:0] fit_span_q;

  always_ff @(posedge clk_i) begin
    rec_len_q  <= rec_len_i;
    fit_span_q <= fit_span_log2_i;
  end

  always_comb begin
    assume (rec_len_i >= LenW'(1) && rec_len_i <= LenW'(MAX_LEN));
    if (!first_q) assume (rec_len_i == rec_len_q && fit_span_log2_i == fit_span_q);
  end

  // DESCRIPTORS
  // Fields are passed on bit by bit, so one free bit of every LAW and of ENTRY is enough to
  // tell the marked descriptor from the others.
  rec_desc_t desc;

  always_comb begin
    desc            = '0;
    desc.gate       = gate_i;
    desc.entry[0]   = entry_bit_i;
    desc.sweep_last = sweep_last_i;
    for (int b = 0; b < NBEAM; b++) begin
      desc.law[b][0] = law_bit_i[b];
    end
  end

  // ITEM SOURCE
  // A shot is a start group, one group for each record sample and an end group. A group is one
  // item of every beam in consecutive cycles, and groups start at least CLK_PER_SAMPLE cycles
  // apart. Shots follow their descriptors in order, and a shot begins only after its descriptor
  // has been pushed. Markers come between groups: an abort while a shot is pending and its end
  // group has not begun, and a sweep-end marker while no shot has begun.
  logic      [      1:0] room_q;  // entries taken, freed two cycles after the popping item
  logic      [      1:0] pop_q;
  logic      [      1:0] pending_q;  // pushed descriptors whose shot has not ended
  logic                  active_q;
  logic      [ PosW-1:0] pos_q;  // next group: 0 start, 1 to L samples, L + 1 end
  logic      [BeamW-1:0] beam_q;
  logic      [ GapW-1:0] gap_q;
  logic      [ PosW-1:0] end_pos;
  logic                  boundary;
  logic                  group_start;
  logic                  marker;
  logic                  push;
  logic                  pop;
  logic                  item_valid;
  slot_tag_t             item_tag;
  logic      [ PosW-1:0] item_pos;
  logic                  shot_end;

  assign end_pos = PosW'(rec_len_q) + 1'b1;
  assign boundary = beam_q == '0;
  assign group_start = rst_ni && !first_q && boundary && issue_i && pending_q != '0 &&
                       gap_q == GapW'(CLK_PER_SAMPLE) && pos_q <= end_pos;
  assign marker = rst_ni && !first_q && boundary && !group_start && (abort_i || sweep_end_i);
  assign push = rst_ni && !first_q && push_i && room_q != 2'd2;

  always_comb begin
    if (abort_i) assume (pending_q != '0 && pos_q <= end_pos && !sweep_end_i);
    if (sweep_end_i) assume (!active_q);
  end

  assign item_pos = group_start ? pos_q : pos_q - 1'b1;

  always_comb begin
    item_valid = 1'b0;
    item_tag   = marker_tag_i;
    if (rst_ni && (group_start || !boundary)) begin
      item_valid     = 1'b1;
      item_tag       = '0;
      item_tag.kind  = SlotData;
      item_tag.beam  = beam_q;
      item_tag.first = item_pos == '0;
      item_tag.last  = item_pos == end_pos;
      item_tag.ovr   = item_tag.last && ovr_i;
      item_tag.clamp = item_tag.last && clamp_i;
      item_tag.norm  = norm_i;
      if (item_tag.first) begin
        item_tag.n = -NIdxW'(Roll);
      end else if (item_tag.last) begin
        item_tag.n = NIdxW'(rec_len_q) + NIdxW'(Roll) - 1'b1;
      end else begin
        item_tag.n = NIdxW'(item_pos) - 1'b1;
      end
    end else if (marker) begin
      item_valid     = 1'b1;
      item_tag.kind  = abort_i ? SlotAbort : SlotSweepEnd;
      item_tag.first = 1'b0;
      item_tag.last  = 1'b0;
    end
  end

  assign pop = item_valid && (item_tag.kind == SlotAbort ||
               (item_tag.kind == SlotData && item_tag.last && item_tag.beam == LastBeam));
  assign shot_end = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= '0;
      pop_q     <= '0;
      pending_q <= '0;
      active_q  <= 1'b0;
      pos_q     <= '0;
      beam_q    <= '0;
      gap_q     <= GapW'(CLK_PER_SAMPLE);
    end else begin
      pop_q     <= {pop_q[0], pop};
      room_q    <= room_q + 2'(push) - 2'(pop_q[1]);
      pending_q <= pending_q + 2'(push) - 2'(shot_end);
      if (group_start) begin
        gap_q    <= GapW'(1);
        active_q <= 1'b1;
        pos_q    <= pos_q + 1'b1;
      end else if (gap_q != GapW'(CLK_PER_SAMPLE)) begin
        gap_q <= gap_q + 1'b1;
      end
      if (group_start || !boundary) begin
        beam_q <= (beam_q == LastBeam) ? '0 : beam_q + 1'b1;
      end
      if (shot_end) begin
        active_q <= 1'b0;
        pos_q    <= '0;
      end
    end
  end

  // ONE MARKED DESCRIPTOR
  logic marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
    end else if (push && mark_i) begin
      marked_q <= 1'b1;
    end
  end

  always_comb begin
    if (marked_q) assume (!mark_i);
  end

  // UNIT
  logic [AxisDw-1:0] gate_tdata;
  logic [TuserW-1:0] gate_tuser;
  logic              gate_tlast;
  logic              gate_tvalid;
  logic              idle;
  logic              ev_gate_drop;
  logic              ev_sweep_end;

  npa_gate #(
      .NBEAM(NBEAM)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_len_i      (rec_len_q),
      .fit_span_log2_i(fit_span_q),
      .desc_valid_i   (push),
      .desc_i         (desc),
      .env_valid_i    (item_valid),
      .env_tag_i      (item_tag),
      .env_gained_i   (env_gained_i),
      .env_ungained_i (env_ungained_i),
      .env_trunc_i    (env_trunc_i),
      .m_gate_tdata_o (gate_tdata),
      .m_gate_tuser_o (gate_tuser),
      .m_gate_tlast_o (gate_tlast),
      .m_gate_tvalid_o(gate_tvalid),
      .m_gate_tready_i(m_gate_tready_i),
      .idle_o         (idle),
      .ev_gate_drop_o (ev_gate_drop),
      .ev_sweep_end_o (ev_sweep_end)
  );

  // CHECKER
  npa_gate_queue_check #(
      .NBEAM(NBEAM)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_valid_i (push),
      .desc_i       (desc),
      .env_valid_i  (item_valid),
      .env_tag_i    (item_tag),
      .queue_ready_i(u_dut.desc_ready),
      .queue_pop_i  (u_dut.desc_pop),
      .res_i        (u_dut.res),
      .mark_i       (mark_i)
  );

  logic unused_outputs;
  assign unused_outputs = ^{gate_tdata, gate_tuser, gate_tlast, gate_tvalid, idle, ev_gate_drop,
                            ev_sweep_end};

endmodule
