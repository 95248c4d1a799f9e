// Delay generator: per beam and lane delay, aperture weight and delay RAM tap address.
`include "npa_assert.svh"

module npa_dgen
  import npa_pkg::*;
#(
    parameter int unsigned NCH       = 64,
    parameter int unsigned NBEAM     = 4,
    parameter int unsigned DLY_DEPTH = 1024,
    parameter int unsigned NLAW      = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // SHOT SETUP
    input logic        [        15:0]           start_delay_i,
    input logic                                 setup_start_i,
    input logic        [MaxNbeam-1:0][LawW-1:0] setup_rx_law_i,
    input logic                                 setup_hdr_valid_i,
    input logic        [   BeamW-1:0]           setup_hdr_beam_i,
    input law_header_t                          setup_hdr_i,
    input logic                                 setup_txap_valid_i,
    input logic                                 setup_txap_tx_i,
    input logic        [   BeamW-1:0]           setup_txap_beam_i,
    input logic        [     NCH-1:0][    31:0] setup_txap_i,
    input logic                                 fire_i,
    input logic        [   WallW-1:0]           fire_wall_i,

    // KNOT READS
    output logic                      knot_rd_valid_o,
    output logic [    LawW-1:0]       knot_rd_law_o,
    output logic [KnotIdxW-1:0]       knot_rd_idx_o,
    input  logic [     NCH-1:0][63:0] knot_rd_data_i,

    // SLOTS
    input logic      slot_valid_i,
    input slot_tag_t slot_tag_i,

    // WINDOW READ AND DELAY OUTPUT
    output logic                                       rd_valid_o,
    output logic      [NCH-1:0][$clog2(DLY_DEPTH)-1:0] rd_addr_o,
    output logic      [NCH-1:0][                  3:0] rd_zero_o,
    output logic                                       dg_valid_o,
    output slot_tag_t                                  dg_tag_o,
    output logic      [NCH-1:0][           PhaseW-1:0] dg_phase_o,
    output logic      [NCH-1:0][          WeightW-1:0] dg_weight_o,
    output logic                                       ev_clamp_o
);

  localparam int unsigned DlyAw = $clog2(DLY_DEPTH);
  localparam int unsigned BeamIdxW = (NBEAM > 1) ? $clog2(NBEAM) : 1;
  localparam int unsigned KnotCntW = KnotIdxW + 1;  // counts to KnotN once every knot is loaded
  localparam int unsigned DepthW = 17;  // n - n_g up to 98,303 for any 16-bit n
  localparam int unsigned GrowSplit = 10;  // growth bits in each partial product
  localparam int unsigned PartW = DepthW + GrowSplit;
  localparam int unsigned GrowQuotW = DepthW + 20 - 16;
  localparam int unsigned BaseW = 19;  // S + n - 2, signed
  localparam logic [BeamIdxW-1:0] LastBeam = BeamIdxW'(NBEAM - 1);

  // A beam index past NBEAM - 1 reads the last beam, so no read can pass the end of a
  // per-beam array at NBEAM 1 or at an NBEAM that is not a power of two.
  function automatic logic [BeamIdxW-1:0] beam_index(input logic [BeamIdxW-1:0] beam);
    return (32'(beam) >= NBEAM) ? LastBeam : beam;
  endfunction

  // SETUP STAGING
  logic      [    LawW-1:0]       law_stage_q     [NBEAM];
  logic      [   KnotN-1:0][15:0] knot_pos_stage_q[NBEAM];
  aperture_t                      aperture_stage_q[NBEAM];
  logic      [BeamIdxW-1:0]       hdr_beam;

  assign hdr_beam = setup_hdr_beam_i[BeamIdxW-1:0];

  always_ff @(posedge clk_i) begin
    if (setup_start_i) begin
      for (int beam = 0; beam < NBEAM; beam++) begin
        law_stage_q[beam] <= setup_rx_law_i[beam];
      end
    end
    if (setup_hdr_valid_i && 32'(setup_hdr_beam_i) < NBEAM) begin
      knot_pos_stage_q[hdr_beam] <= setup_hdr_i.knot_pos;
      aperture_stage_q[hdr_beam] <= setup_hdr_i.aperture;
    end
  end

  // SHOT LAWS
  // Setup values take effect on the fire. A setup can start while the previous shot's last slots
  // are still in this pipeline, and those slots must keep the old law.
  logic        [ LawW-1:0]       law_q         [NBEAM];
  logic        [KnotN-1:0][15:0] knot_pos_q    [NBEAM];
  aperture_t                     aperture_q    [NBEAM];
  logic signed [     12:0]       half_room_q   [NBEAM];  // h_max - h0
  logic        [     15:0]       start_delay_q;
  logic        [DlyAw-1:0]       fire_wall_q;

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      for (int beam = 0; beam < NBEAM; beam++) begin
        law_q[beam] <= law_stage_q[beam];
        knot_pos_q[beam] <= knot_pos_stage_q[beam];
        aperture_q[beam] <= aperture_stage_q[beam];
        half_room_q[beam] <= 13'(aperture_stage_q[beam].half_max)
            - 13'(aperture_stage_q[beam].half_start);
      end
      start_delay_q <= start_delay_i;
      fire_wall_q   <= fire_wall_i[DlyAw-1:0];
    end
  end

  // SETUP KNOT READS
  logic                setup_busy_q;
  logic [BeamIdxW-1:0] setup_beam_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_busy_q <= 1'b0;
      setup_beam_q <= '0;
    end else if (setup_start_i) begin
      setup_busy_q <= 1'b1;
      setup_beam_q <= '0;
    end else if (setup_busy_q) begin
      setup_busy_q <= setup_beam_q != LastBeam;
      setup_beam_q <= setup_beam_q + 1'b1;
    end
  end

  // SLOT DECODE
  logic                slot_data;
  logic                slot_abort;
  logic [BeamIdxW-1:0] slot_beam;
  logic [KnotCntW-1:0] knot_cnt_q [NBEAM];
  logic [KnotCntW-1:0] knot_cnt;
  logic [KnotIdxW-1:0] knot_idx;
  logic [        15:0] pos_now;
  logic [        15:0] pos_after;
  logic [        16:0] n_next;
  logic                knot_load;
  logic                knot_fetch;
  logic [KnotIdxW-1:0] fetch_idx;

  assign slot_data = slot_valid_i && slot_tag_i.kind == SlotData;
  assign slot_abort = slot_valid_i && slot_tag_i.kind == SlotAbort;
  assign slot_beam = slot_tag_i.beam[BeamIdxW-1:0];
  assign knot_cnt = slot_tag_i.first ? '0 : knot_cnt_q[beam_index(slot_beam)];
  assign knot_idx = knot_cnt[KnotIdxW-1:0];
  assign pos_now = knot_pos_q[beam_index(slot_beam)][knot_idx];
  assign pos_after = knot_pos_q[beam_index(slot_beam)][knot_idx+1'b1];
  assign n_next = 17'(slot_tag_i.n) + 17'd1;

  // Knot j loads at n == P_j. The next one is fetched in the slot of P_j - 1, which is the
  // loading slot itself when two knots are one sample apart.
  assign knot_load = slot_data && !knot_cnt[KnotIdxW] && !slot_tag_i.n[NIdxW-1]
      && slot_tag_i.n[15:0] == pos_now;

  // The last slot fetches nothing because its read could meet the knot 0 reads of the next setup.
  always_comb begin
    if (!slot_data || slot_tag_i.last) begin
      knot_fetch = 1'b0;
    end else if (knot_load) begin
      knot_fetch = knot_idx != KnotIdxW'(KnotN - 1) && n_next == {1'b0, pos_after};
    end else begin
      knot_fetch = knot_cnt != '0 && !knot_cnt[KnotIdxW] && n_next == {1'b0, pos_now};
    end
  end

  assign fetch_idx = knot_idx + KnotIdxW'(knot_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int beam = 0; beam < NBEAM; beam++) begin
        knot_cnt_q[beam] <= '0;
      end
    end else if (slot_abort) begin
      for (int beam = 0; beam < NBEAM; beam++) begin
        knot_cnt_q[beam] <= '0;
      end
    end else if (slot_data) begin
      knot_cnt_q[slot_beam] <= knot_cnt + KnotCntW'(knot_load);
    end
  end

  // APERTURE DEPTH
  // The growth term is a multiply rather than an accumulator, because n_g can lie up to 65,536
  // samples before the first slot and an accumulator would need that product as its start.
  logic signed [DepthW:0] depth_signed;
  logic [DepthW-1:0] depth;
  slot_tag_t slot_tag;

  assign depth_signed = (DepthW + 1)'(slot_tag_i.n)
      - (DepthW + 1)'(aperture_q[beam_index(slot_beam)].growth_start);
  assign depth = depth_signed[DepthW] ? '0 : depth_signed[DepthW-1:0];

  always_comb begin
    slot_tag = slot_tag_i;
    slot_tag.norm = slot_data && aperture_q[beam_index(slot_beam)].normalize;
  end

  // KNOT READ PORT
  logic                knot_rd_valid_q;
  logic [    LawW-1:0] knot_rd_law_q;
  logic [KnotIdxW-1:0] knot_rd_idx_q;
  logic [BeamIdxW-1:0] knot_rd_beam_q;
  logic [LawRdLat-1:0] capture_valid_q;
  logic [BeamIdxW-1:0] capture_beam_q  [LawRdLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      knot_rd_valid_q <= 1'b0;
      knot_rd_law_q   <= '0;
      knot_rd_idx_q   <= '0;
      knot_rd_beam_q  <= '0;
    end else begin
      knot_rd_valid_q <= setup_busy_q || knot_fetch;
      if (setup_busy_q) begin
        knot_rd_law_q  <= law_stage_q[beam_index(setup_beam_q)];
        knot_rd_idx_q  <= '0;
        knot_rd_beam_q <= setup_beam_q;
      end else if (knot_fetch) begin
        knot_rd_law_q  <= law_q[beam_index(slot_beam)];
        knot_rd_idx_q  <= fetch_idx;
        knot_rd_beam_q <= slot_beam;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= '0;
      for (int stage = 0; stage < LawRdLat; stage++) begin
        capture_beam_q[stage] <= '0;
      end
    end else begin
      capture_valid_q[0] <= knot_rd_valid_q;
      capture_beam_q[0]  <= knot_rd_beam_q;
      for (int stage = 1; stage < LawRdLat; stage++) begin
        capture_valid_q[stage] <= capture_valid_q[stage-1];
        capture_beam_q[stage]  <= capture_beam_q[stage-1];
      end
    end
  end

  assign knot_rd_valid_o = knot_rd_valid_q;
  assign knot_rd_law_o   = knot_rd_law_q;
  assign knot_rd_idx_o   = knot_rd_idx_q;

  // STAGE 1: GROWTH PRODUCT AND BASE
  logic                   st1_valid_q;
  logic                   st1_data_q;
  logic                   st1_load_q;
  slot_tag_t              st1_tag_q;
  logic      [DepthW-1:0] st1_depth_q;
  logic      [      19:0] st1_growth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_valid_q <= 1'b0;
      st1_data_q  <= 1'b0;
    end else begin
      st1_valid_q <= slot_valid_i;
      st1_data_q  <= slot_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_valid_i) begin
      st1_load_q   <= knot_load;
      st1_tag_q    <= slot_tag;
      st1_depth_q  <= depth;
      st1_growth_q <= aperture_q[beam_index(slot_beam)].growth;
    end
  end

  logic        [BeamIdxW-1:0] st1_beam;
  logic        [         2:0] st1_taper_log2;
  logic        [  DepthW-1:0] st1_part_low;  // bits 26:10 of depth * growth[9:0]
  logic        [   PartW-1:0] st1_part_high;
  logic        [         2:0] st1_shift;
  logic signed [   BaseW-1:0] st1_base;
  logic        [   DlyAw-1:0] st1_wall;

  assign st1_beam = st1_tag_q.beam[BeamIdxW-1:0];
  assign st1_taper_log2 = aperture_q[beam_index(st1_beam)].taper_log2;

  // The growth product is split into two partial products here and summed in stage 2. The low
  // ten bits of the low part cannot carry into bit 16, so they are dropped.
  assign st1_part_low = DepthW'((PartW'(st1_depth_q) * PartW'(st1_growth_q[GrowSplit-1:0]))
      >> GrowSplit);
  assign st1_part_high = PartW'(st1_depth_q) * PartW'(st1_growth_q[19:GrowSplit]);
  assign st1_shift = (st1_taper_log2 >= 3'd6) ? 3'd0 : 3'd6 - st1_taper_log2;
  assign st1_base = $signed({3'b0, start_delay_q}) + BaseW'(st1_tag_q.n) - BaseW'(2);
  assign st1_wall = fire_wall_q + DlyAw'(start_delay_q) + DlyAw'(st1_tag_q.n) - DlyAw'(2);

  // STAGE 2: ACCUMULATE AND HALF-WIDTH
  logic                     st2_valid_q;
  logic                     st2_data_q;
  slot_tag_t                st2_tag_q;
  logic        [DepthW-1:0] st2_part_low_q;
  logic        [ PartW-1:0] st2_part_high_q;
  logic        [      11:0] st2_center_q;
  logic                     st2_enable_q;
  logic        [       2:0] st2_shift_q;
  logic signed [ BaseW-1:0] st2_base_q;
  logic        [ DlyAw-1:0] st2_wall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st2_valid_q <= 1'b0;
      st2_data_q  <= 1'b0;
    end else begin
      st2_valid_q <= st1_valid_q;
      st2_data_q  <= st1_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st1_valid_q) begin
      st2_tag_q       <= st1_tag_q;
      st2_part_low_q  <= st1_part_low;
      st2_part_high_q <= st1_part_high;
      st2_center_q    <= aperture_q[beam_index(st1_beam)].center;
      st2_enable_q    <= aperture_q[beam_index(st1_beam)].enable;
      st2_shift_q     <= st1_shift;
      st2_base_q      <= st1_base;
      st2_wall_q      <= st1_wall;
    end
  end

  logic        [ BeamIdxW-1:0] st2_beam;
  logic        [GrowQuotW-1:0] st2_grow;
  logic signed [  GrowQuotW:0] st2_grow_wide;
  logic signed [  GrowQuotW:0] st2_room;
  logic        [         11:0] st2_half;

  assign st2_beam = st2_tag_q.beam[BeamIdxW-1:0];
  assign st2_grow = GrowQuotW'((PartW'(st2_part_low_q) + st2_part_high_q) >> (16 - GrowSplit));
  assign st2_grow_wide = {1'b0, st2_grow};
  assign st2_room = (GrowQuotW + 1)'(half_room_q[beam_index(st2_beam)]);

  // min(h_max, h0 + q) is a compare against h_max - h0 beside the add, to keep one adder level.
  assign st2_half = (st2_grow_wide >= st2_room) ? aperture_q[beam_index(st2_beam)].half_max
      : aperture_q[beam_index(st2_beam)].half_start + st2_grow[11:0];

  // STAGE 3: ROUND, CLAMP AND TAPER
  logic                    st3_valid_q;
  logic                    st3_data_q;
  slot_tag_t               st3_tag_q;
  logic        [     11:0] st3_half_q;
  logic        [     11:0] st3_center_q;
  logic                    st3_enable_q;
  logic        [      2:0] st3_shift_q;
  logic signed [BaseW-1:0] st3_base_q;
  logic        [DlyAw-1:0] st3_wall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st3_valid_q <= 1'b0;
      st3_data_q  <= 1'b0;
    end else begin
      st3_valid_q <= st2_valid_q;
      st3_data_q  <= st2_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st2_valid_q) begin
      st3_tag_q    <= st2_tag_q;
      st3_half_q   <= st2_half;
      st3_center_q <= st2_center_q;
      st3_enable_q <= st2_enable_q;
      st3_shift_q  <= st2_shift_q;
      st3_base_q   <= st2_base_q;
      st3_wall_q   <= st2_wall_q;
    end
  end

  // STAGE 4: TAP ADDRESS AND WEIGHT
  logic                    st4_valid_q;
  logic                    st4_data_q;
  slot_tag_t               st4_tag_q;
  logic signed [BaseW-1:0] st4_base_q;
  logic        [DlyAw-1:0] st4_wall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st4_valid_q <= 1'b0;
      st4_data_q  <= 1'b0;
    end else begin
      st4_valid_q <= st3_valid_q;
      st4_data_q  <= st3_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st3_valid_q) begin
      st4_tag_q  <= st3_tag_q;
      st4_base_q <= st3_base_q;
      st4_wall_q <= st3_wall_q;
    end
  end

  // LANES
  logic           apod_we;
  logic [NCH-1:0] lane_clamp;

  assign apod_we = setup_txap_valid_i && !setup_txap_tx_i && 32'(setup_txap_beam_i) < NBEAM;

  for (genvar lane = 0; lane < NCH; lane++) begin : g_lane
    txap_t lane_txap;

    logic  unused_txap;

    assign lane_txap = txap_t'(setup_txap_i[lane]);
    assign unused_txap = ^{lane_txap.rsvd_hi, lane_txap.rsvd_lo, lane_txap.tx_en, lane_txap.tx_delay};

    npa_dgen_lane #(
        .NBEAM    (NBEAM),
        .DLY_DEPTH(DLY_DEPTH),
        .LANE     (lane)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .apod_we_i       (apod_we),
        .apod_beam_i     (setup_txap_beam_i[BeamIdxW-1:0]),
        .apod_i          (lane_txap.apod),
        .fire_i          (fire_i),
        .knot_we_i       (capture_valid_q[LawRdLat-1]),
        .knot_beam_i     (capture_beam_q[LawRdLat-1]),
        .knot_i          (knot_t'(knot_rd_data_i[lane])),
        .acc_next_valid_i(st1_data_q),
        .acc_next_beam_i (st1_beam),
        .acc_next_first_i(st1_tag_q.first),
        .acc_next_load_i (st1_load_q),
        .round_valid_i   (st3_data_q),
        .taper_enable_i  (st3_enable_q),
        .taper_center_i  (st3_center_q),
        .taper_half_i    (st3_half_q),
        .taper_shift_i   (st3_shift_q),
        .addr_valid_i    (st4_valid_q),
        .addr_data_i     (st4_data_q),
        .addr_beam_i     (st4_tag_q.beam[BeamIdxW-1:0]),
        .addr_base_i     (st4_base_q),
        .addr_wall_i     (st4_wall_q),
        .clamp_o         (lane_clamp[lane]),
        .rd_addr_o       (rd_addr_o[lane]),
        .rd_zero_o       (rd_zero_o[lane]),
        .phase_o         (dg_phase_o[lane]),
        .weight_o        (dg_weight_o[lane])
    );
  end

  // RECORD CLAMP FLAG
  logic                st4_abort;
  logic [BeamIdxW-1:0] st4_beam;
  logic                any_clamp;
  logic                record_clamp;
  logic                clamp_q      [NBEAM];

  assign st4_abort    = st4_valid_q && st4_tag_q.kind == SlotAbort;
  assign st4_beam     = st4_tag_q.beam[BeamIdxW-1:0];
  assign any_clamp    = |lane_clamp;
  assign record_clamp = (!st4_tag_q.first && clamp_q[beam_index(st4_beam)]) || any_clamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int beam = 0; beam < NBEAM; beam++) begin
        clamp_q[beam] <= 1'b0;
      end
    end else if (st4_abort) begin
      for (int beam = 0; beam < NBEAM; beam++) begin
        clamp_q[beam] <= 1'b0;
      end
    end else if (st4_valid_q && st4_data_q) begin
      clamp_q[st4_beam] <= record_clamp;
    end
  end

  // OUTPUT
  slot_tag_t st4_tag_out;
  logic      rd_valid_q;
  logic      dg_valid_q;
  slot_tag_t dg_tag_q;
  logic      ev_clamp_q;

  always_comb begin
    st4_tag_out = st4_tag_q;
    if (st4_data_q && st4_tag_q.last && record_clamp) begin
      st4_tag_out.clamp = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      dg_valid_q <= 1'b0;
      dg_tag_q   <= '0;
      ev_clamp_q <= 1'b0;
    end else begin
      rd_valid_q <= st4_valid_q && st4_data_q;
      dg_valid_q <= st4_valid_q;
      ev_clamp_q <= st4_valid_q && st4_data_q && any_clamp;
      if (st4_valid_q) begin
        dg_tag_q <= st4_tag_out;
      end
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign dg_valid_o = dg_valid_q;
  assign dg_tag_o   = dg_tag_q;
  assign ev_clamp_o = ev_clamp_q;

  logic unused_inputs;
  assign unused_inputs = ^{fire_wall_i, setup_rx_law_i, setup_hdr_i.gate, setup_hdr_beam_i,
                           setup_txap_i, setup_txap_beam_i, slot_tag_i.beam, slot_tag_i.norm,
                           st1_tag_q.beam, st2_tag_q.beam, st4_tag_q.beam};

  // ASSERTIONS
  `NPA_ASSERT_INIT(nbeam_range_a, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT_INIT(nch_range_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(dly_depth_a,
                   DLY_DEPTH >= 256 && DLY_DEPTH <= 4096 && (DLY_DEPTH & (DLY_DEPTH - 1)) == 0)
  `NPA_ASSERT_INIT(nlaw_range_a, NLAW >= 32 && NLAW <= 256)
  `NPA_ASSERT(slot_beam_range_a,
              slot_valid_i && slot_tag_i.kind == SlotData |-> 32'(slot_tag_i.beam) < NBEAM)
  `NPA_ASSERT(slot_kind_a,
              slot_valid_i |-> slot_tag_i.kind inside {SlotData, SlotAbort, SlotSweepEnd})
  `NPA_ASSERT(knot_source_a, !(setup_busy_q && knot_fetch))
  `NPA_ASSERT(knot_law_range_a, knot_rd_valid_o |-> 32'(knot_rd_law_o) < NLAW)
  `NPA_ASSERT(knot_fetch_idx_a, knot_fetch |-> fetch_idx != '0)
  `NPA_ASSERT(rd_with_dg_a, rd_valid_o |-> dg_valid_o && dg_tag_o.kind == SlotData)
  `NPA_ASSERT(dg_data_rd_a, dg_valid_o && dg_tag_o.kind == SlotData |-> rd_valid_o)
  `NPA_ASSERT(clamp_event_a, ev_clamp_o |-> rd_valid_o)
  `NPA_ASSERT_KNOWN(knot_rd_valid_known_a, knot_rd_valid_o)
  `NPA_ASSERT_KNOWN(rd_valid_known_a, rd_valid_o)
  `NPA_ASSERT_KNOWN(dg_valid_known_a, dg_valid_o)
  `NPA_ASSERT_KNOWN(ev_clamp_known_a, ev_clamp_o)
  `NPA_ASSERT(knot_rd_known_a, knot_rd_valid_o |-> !$isunknown({knot_rd_law_o, knot_rd_idx_o}))
  `NPA_ASSERT(rd_known_a, rd_valid_o |-> !$isunknown({rd_addr_o, rd_zero_o}))
  `NPA_ASSERT(dg_known_a, dg_valid_o |-> !$isunknown({dg_tag_o, dg_phase_o, dg_weight_o}))
  `NPA_COVER(knot_adjacent_c, knot_load && knot_fetch)
  `NPA_COVER(knot_last_c, knot_fetch && fetch_idx == KnotIdxW'(KnotN - 1))
  `NPA_COVER(record_clamp_c, dg_valid_o && dg_tag_o.clamp)
  `NPA_COVER(abort_c, st4_abort)

endmodule
