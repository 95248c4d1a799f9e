// Decimation, beat packing, closing beats and the record stream FIFO.
`include "npa_assert.svh"

module npa_post_out
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic      [        4:0] decim_i,
    input  logic                    desc_valid_i,
    input  rec_desc_t               desc_i,
    input  logic                    valid_i,
    input  slot_tag_t               tag_i,
    input  logic      [  NIdxW-1:0] index_i,
    input  logic                    item_i,
    input  logic                    final_i,
    input  logic      [   EnvW-1:0] gained_i,
    input  logic      [   EnvW-1:0] ungained_i,
    input  logic      [SampleW-1:0] sample_i,
    input  logic      [  SampleW:0] key_i,
    output logic                    env_valid_o,
    output slot_tag_t               env_tag_o,
    output logic      [   EnvW-1:0] env_gained_o,
    output logic      [   EnvW-1:0] env_ungained_o,
    output logic                    env_trunc_o,
    output logic      [ AxisDw-1:0] m_rec_tdata_o,
    output logic      [ TuserW-1:0] m_rec_tuser_o,
    output logic                    m_rec_tlast_o,
    output logic                    m_rec_tvalid_o,
    input  logic                    m_rec_tready_i,
    output logic                    desc_held_o,
    output logic                    retire_o,
    output logic                    ev_trunc_o,
    output logic                    ev_lost_o
);

  localparam int unsigned GroupW = 4;
  localparam int unsigned SlotsPerBeat = AxisDw / SampleW;
  localparam int unsigned PosW = $clog2(SlotsPerBeat);
  localparam int unsigned PackW = AxisDw - SampleW;
  localparam int unsigned CountW = 16;
  localparam int unsigned LostW = 16;
  localparam int unsigned BeatW = AxisDw + TuserW + 1;
  localparam int unsigned FifoCountW = $clog2(OutFifoDepth + 1);
  localparam int unsigned DescDepth = 2;

  typedef struct packed {
    logic [MaxNbeam-1:0][LawW-1:0] law;
    logic [15:0]                   entry;
  } desc_entry_t;

  // DECIMATION
  // Group position and best sample of every beam, updated once per record sample.
  logic [ GroupW-1:0] group_q      [NBEAM];
  logic [SampleW-1:0] best_q       [NBEAM];
  logic [  SampleW:0] best_key_q   [NBEAM];
  logic [ GroupW-1:0] group_cur;
  logic [SampleW-1:0] best_cur;
  logic [  SampleW:0] best_key_cur;
  logic               in_data;
  logic               take;
  logic [SampleW-1:0] pick;
  logic [  SampleW:0] pick_key;
  logic               group_end;

  assign in_data = valid_i && tag_i.kind == SlotData;

  always_comb begin
    group_cur    = '0;
    best_cur     = '0;
    best_key_cur = '0;
    for (int b = 0; b < NBEAM; b++) begin
      if (tag_i.beam == BeamW'(b)) begin
        group_cur    = group_q[b];
        best_cur     = best_q[b];
        best_key_cur = best_key_q[b];
      end
    end
  end

  assign take      = group_cur == '0 || key_i > best_key_cur;
  assign pick      = take ? sample_i : best_cur;
  assign pick_key  = take ? key_i : best_key_cur;
  assign group_end = final_i || {1'b0, group_cur} == decim_i - 5'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NBEAM; b++) begin
        group_q[b] <= '0;
      end
    end else if (in_data) begin
      for (int b = 0; b < NBEAM; b++) begin
        if (tag_i.beam == BeamW'(b)) begin
          if (tag_i.first || (item_i && group_end)) begin
            group_q[b] <= '0;
          end else if (item_i) begin
            group_q[b] <= group_q[b] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_data && item_i) begin
      for (int b = 0; b < NBEAM; b++) begin
        if (tag_i.beam == BeamW'(b)) begin
          best_q[b]     <= pick;
          best_key_q[b] <= pick_key;
        end
      end
    end
  end

  // PACKING STAGE INPUT
  logic                      valid_q;
  slot_tag_t                 tag_q;
  logic signed [  NIdxW-1:0] index_q;
  logic                      item_q;
  logic                      final_q;
  logic                      emit_q;
  logic        [SampleW-1:0] value_q;
  logic        [   EnvW-1:0] gained_q;
  logic        [   EnvW-1:0] ungained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      item_q  <= 1'b0;
      final_q <= 1'b0;
      emit_q  <= 1'b0;
    end else begin
      valid_q <= valid_i;
      item_q  <= in_data && item_i;
      final_q <= in_data && final_i;
      emit_q  <= in_data && item_i && group_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tag_q      <= tag_i;
      index_q    <= index_i;
      value_q    <= pick;
      gained_q   <= gained_i;
      ungained_q <= ungained_i;
    end
  end

  // DESCRIPTOR QUEUE
  desc_entry_t       desc_q       [DescDepth];
  logic              desc_wr_q;
  logic              desc_rd_q;
  logic        [1:0] desc_count_q;
  logic              desc_pop;
  desc_entry_t       desc_head;

  assign desc_head = desc_q[desc_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q    <= 1'b0;
      desc_rd_q    <= 1'b0;
      desc_count_q <= '0;
    end else begin
      if (desc_valid_i) begin
        desc_wr_q <= !desc_wr_q;
      end
      if (desc_pop) begin
        desc_rd_q <= !desc_rd_q;
      end
      if (desc_valid_i && !desc_pop) begin
        desc_count_q <= desc_count_q + 1'b1;
      end else if (desc_pop && !desc_valid_i) begin
        desc_count_q <= desc_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_valid_i) begin
      desc_q[desc_wr_q] <= '{law: desc_i.law, entry: desc_i.entry};
    end
  end

  // RECORD STATE PER BEAM
  logic              open_q     [NBEAM];  // record started with a free closing slot
  logic              trunc_q    [NBEAM];
  logic              sent_q     [NBEAM];  // a beat of the record reached the FIFO
  logic [CountW-1:0] count_q    [NBEAM];
  logic [ LostW-1:0] lost_q     [NBEAM];
  logic [  PosW-1:0] pos_q      [NBEAM];
  logic [ PackW-1:0] pack_q     [NBEAM];
  logic              park_q     [NBEAM];  // closing beat waiting outside the FIFO
  logic [ BeatW-1:0] park_beat_q[NBEAM];

  logic              open_cur;
  logic              trunc_cur;
  logic              sent_cur;
  logic [CountW-1:0] count_cur;
  logic [ LostW-1:0] lost_cur;
  logic [  PosW-1:0] pos_cur;
  logic [ PackW-1:0] pack_cur;
  logic              park_cur;

  always_comb begin
    open_cur  = 1'b0;
    trunc_cur = 1'b0;
    sent_cur  = 1'b0;
    count_cur = '0;
    lost_cur  = '0;
    pos_cur   = '0;
    pack_cur  = '0;
    park_cur  = 1'b0;
    for (int b = 0; b < NBEAM; b++) begin
      if (tag_q.beam == BeamW'(b)) begin
        open_cur  = open_q[b];
        trunc_cur = trunc_q[b];
        sent_cur  = sent_q[b];
        count_cur = count_q[b];
        lost_cur  = lost_q[b];
        pos_cur   = pos_q[b];
        pack_cur  = pack_q[b];
        park_cur  = park_q[b];
      end
    end
  end

  // SLOT EVENTS
  logic              slot_data;
  logic              slot_abort;
  logic              rec_start;
  logic              rec_lost;
  logic              rec_end;
  logic              emit;
  logic              beat_done;
  logic [AxisDw-1:0] beat_data;
  logic              data_want;

  assign slot_data  = valid_q && tag_q.kind == SlotData;
  assign slot_abort = valid_q && tag_q.kind == SlotAbort;
  assign rec_start  = slot_data && tag_q.first;
  assign rec_lost   = rec_start && park_cur;
  assign rec_end    = slot_data && tag_q.last && open_cur;
  assign emit       = emit_q && open_cur;
  assign beat_done  = emit && (pos_cur == PosW'(SlotsPerBeat - 1) || final_q);
  assign beat_data  = AxisDw'(pack_cur) | (AxisDw'(value_q) << (SampleW * pos_cur));
  assign data_want  = beat_done && !trunc_cur;
  assign desc_pop   = slot_abort || (slot_data && tag_q.last && tag_q.beam == BeamW'(NBEAM - 1));

  // BEAT CONTENTS
  function automatic logic [BeatW-1:0] closing_beat(
      input logic [BeamW-1:0] beam, input logic [LawW-1:0] law, input logic [15:0] entry,
      input logic [CountW-1:0] count, input logic [LostW-1:0] lost, input logic trunc,
      input logic abort, input logic ovr, input logic clamp, input logic sent);
    tuser_t user;
    logic [AxisDw-1:0] data;
    user       = '0;
    user.law   = law;
    user.start = !sent;
    user.trunc = trunc || abort;
    user.beam  = beam;
    data       = {entry, 12'h000, clamp, ovr, abort, trunc, lost, count};
    return {1'b1, user, data};
  endfunction

  logic   [BeatW-1:0] pipe_beat;
  tuser_t             data_user;

  always_comb begin
    data_user       = '0;
    data_user.law   = desc_head.law[tag_q.beam];
    data_user.start = !sent_cur;
    data_user.beam  = tag_q.beam;
    if (rec_end) begin
      pipe_beat = closing_beat(
        tag_q.beam,
        desc_head.law[tag_q.beam],
        desc_head.entry,
        count_cur,
        lost_cur,
        trunc_cur,
        1'b0,
        tag_q.ovr,
        tag_q.clamp,
        sent_cur
      );
    end else begin
      pipe_beat = {1'b0, data_user, beat_data};
    end
  end

  // FIFO WRITE ARBITRATION
  // A waiting closing beat takes the write port ahead of the pipeline. A data beat that
  // loses the port is dropped like one that finds the FIFO full.
  logic                  fifo_ready;
  logic                  fifo_push;
  logic [     BeatW-1:0] fifo_wdata;
  logic [FifoCountW-1:0] fifo_count;
  logic [     BeatW-1:0] fifo_rdata;
  logic                  park_any;
  logic [     BeamW-1:0] drain_beam;
  logic                  drain;
  logic                  pipe_port;
  logic                  data_write;
  logic                  data_drop;
  logic                  close_write;
  logic                  close_park;
  logic [     BeatW-1:0] drain_beat;

  always_comb begin
    park_any   = 1'b0;
    drain_beam = '0;
    drain_beat = '0;
    for (int b = NBEAM - 1; b >= 0; b--) begin
      if (park_q[b]) begin
        park_any   = 1'b1;
        drain_beam = BeamW'(b);
        drain_beat = park_beat_q[b];
      end
    end
  end

  assign drain       = park_any && fifo_ready;
  assign pipe_port   = fifo_ready && !park_any;
  assign data_write  = data_want && pipe_port;
  assign data_drop   = data_want && !pipe_port;
  assign close_write = rec_end && pipe_port;
  assign close_park  = rec_end && !pipe_port;
  assign fifo_push   = drain || data_write || close_write;
  assign fifo_wdata  = drain ? drain_beat : pipe_beat;

  npa_fifo #(
      .WIDTH(BeatW),
      .DEPTH(OutFifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_wdata),
      .out_valid_o(m_rec_tvalid_o),
      .out_ready_i(m_rec_tready_i),
      .out_data_o (fifo_rdata),
      .count_o    (fifo_count)
  );

  // The FIFO's read data is unknown while it is empty, so tlast is gated to stay known.
  assign m_rec_tlast_o = m_rec_tvalid_o && fifo_rdata[BeatW-1];
  assign {m_rec_tuser_o, m_rec_tdata_o} = fifo_rdata[BeatW-2:0];

  // RECORD STATE UPDATE
  // An abort closes every open record at once. Each of them has a free closing slot,
  // because a record only opens while its slot is free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NBEAM; b++) begin
        open_q[b]  <= 1'b0;
        trunc_q[b] <= 1'b0;
        sent_q[b]  <= 1'b0;
        count_q[b] <= '0;
        lost_q[b]  <= '0;
        pos_q[b]   <= '0;
        pack_q[b]  <= '0;
        park_q[b]  <= 1'b0;
      end
    end else begin
      for (int b = 0; b < NBEAM; b++) begin
        if (drain && drain_beam == BeamW'(b)) begin
          park_q[b] <= 1'b0;
        end
        if (slot_abort && open_q[b]) begin
          open_q[b] <= 1'b0;
          lost_q[b] <= '0;
          park_q[b] <= 1'b1;
        end
        if (tag_q.beam == BeamW'(b)) begin
          if (rec_lost) begin
            open_q[b] <= 1'b0;
            if (lost_q[b] != '1) begin
              lost_q[b] <= lost_q[b] + 1'b1;
            end
          end else if (rec_start) begin
            open_q[b]  <= 1'b1;
            trunc_q[b] <= 1'b0;
            sent_q[b]  <= 1'b0;
            count_q[b] <= '0;
            pos_q[b]   <= '0;
            pack_q[b]  <= '0;
          end
          if (emit) begin
            if (beat_done) begin
              pos_q[b]  <= '0;
              pack_q[b] <= '0;
            end else begin
              pos_q[b]  <= pos_q[b] + 1'b1;
              pack_q[b] <= beat_data[PackW-1:0];
            end
          end
          if (data_write) begin
            sent_q[b]  <= 1'b1;
            count_q[b] <= count_q[b] + CountW'(pos_q[b]) + CountW'(1);
          end
          if (data_drop) begin
            trunc_q[b] <= 1'b1;
          end
          if (rec_end) begin
            open_q[b] <= 1'b0;
            lost_q[b] <= '0;
          end
          if (close_park) begin
            park_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NBEAM; b++) begin
      if (slot_abort && open_q[b]) begin
        park_beat_q[b] <= closing_beat(
            BeamW'(b),
            desc_head.law[b],
            desc_head.entry,
            count_q[b],
            lost_q[b],
            trunc_q[b],
            1'b1,
            1'b0,
            1'b0,
            sent_q[b]
        );
      end else if (close_park && tag_q.beam == BeamW'(b)) begin
        park_beat_q[b] <= pipe_beat;
      end
    end
  end

  // ENVELOPE ITEMS
  // Start and end items carry the record tag, sample items carry the record sample index.
  logic      env_item;
  slot_tag_t env_tag;

  assign env_item = slot_data ? (tag_q.first || tag_q.last || item_q) : valid_q;

  always_comb begin
    env_tag = tag_q;
    if (item_q) begin
      env_tag.n = index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_valid_o <= 1'b0;
      env_trunc_o <= 1'b0;
      ev_trunc_o  <= 1'b0;
      ev_lost_o   <= 1'b0;
    end else begin
      env_valid_o <= env_item;
      env_trunc_o <= slot_data && open_cur && (trunc_cur || data_drop);
      ev_trunc_o  <= data_drop && !trunc_cur;
      ev_lost_o   <= rec_lost;
    end
  end

  always_ff @(posedge clk_i) begin
    if (env_item) begin
      env_tag_o      <= env_tag;
      env_gained_o   <= item_q ? gained_q : '0;
      env_ungained_o <= item_q ? ungained_q : '0;
    end
  end

  assign desc_held_o = desc_count_q != '0;
  assign retire_o    = valid_q;

  logic unused_out;
  assign unused_out = ^{fifo_count, desc_i.gate, desc_i.sweep_last};

  // ASSERTIONS
  `NPA_ASSERT_INIT(out_nbeam_a, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT(out_fifo_room_a, fifo_push |-> fifo_ready)
  `NPA_ASSERT(out_one_write_a, $onehot0({drain, data_write, close_write}))
  `NPA_ASSERT(out_park_free_a, close_park |-> !park_cur)
  `NPA_ASSERT(out_desc_overflow_a, desc_valid_i |-> desc_count_q < 2'd2 || desc_pop)
  `NPA_ASSERT(out_desc_underflow_a, desc_pop |-> desc_count_q != '0)
  `NPA_ASSERT(out_desc_bound_a, desc_count_q <= 2'd2)
  `NPA_ASSERT(out_data_desc_a, slot_data |-> desc_count_q != '0)
  `NPA_ASSERT(out_beam_range_a, valid_i && tag_i.kind == SlotData |-> int'(tag_i.beam) < NBEAM)
  `NPA_ASSERT(out_decim_range_a, in_data && item_i |-> decim_i >= 5'd1 && decim_i <= 5'd16)
  `NPA_ASSERT(out_final_emit_a, final_q |-> emit_q)
  `NPA_ASSERT_KNOWN(out_env_valid_known_a, env_valid_o)
  `NPA_ASSERT_KNOWN(out_push_known_a, fifo_push)
  `NPA_ASSERT_KNOWN(out_tlast_known_a, {m_rec_tvalid_o, m_rec_tlast_o})

  for (genvar b = 0; b < NBEAM; b++) begin : g_park_check
    `NPA_ASSERT(out_abort_park_free_a, slot_abort && open_q[b] |-> !park_q[b])
  end

  `NPA_COVER(out_trunc_c, data_drop && !trunc_cur)
  `NPA_COVER(out_lost_c, rec_lost)
  `NPA_COVER(out_park_c, close_park)
  `NPA_COVER(out_drain_c, drain)
  `NPA_COVER(out_abort_close_c, slot_abort && open_q[0])

endmodule
