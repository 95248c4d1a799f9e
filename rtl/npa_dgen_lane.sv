// One lane of the delay generator: knot segment accumulators, rounding, taper and tap address.
`include "npa_assert.svh"

module npa_dgen_lane
  import npa_pkg::*;
#(
    parameter  int unsigned NBEAM     = 4,
    parameter  int unsigned DLY_DEPTH = 1024,
    parameter  int unsigned LANE      = 0,
    localparam int unsigned BeamIdxW  = (NBEAM > 1) ? $clog2(NBEAM) : 1,
    localparam int unsigned DlyAw     = $clog2(DLY_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // APODIZATION SETUP
    input logic                apod_we_i,
    input logic [BeamIdxW-1:0] apod_beam_i,
    input logic [   ApodW-1:0] apod_i,
    input logic                fire_i,

    // KNOT PREFETCH
    input logic                 knot_we_i,
    input logic  [BeamIdxW-1:0] knot_beam_i,
    input knot_t                knot_i,

    // ACCUMULATE STAGE, ONE CYCLE AHEAD
    input logic                acc_next_valid_i,
    input logic [BeamIdxW-1:0] acc_next_beam_i,
    input logic                acc_next_first_i,
    input logic                acc_next_load_i,

    // ROUND AND TAPER STAGE
    input logic        round_valid_i,
    input logic        taper_enable_i,
    input logic [11:0] taper_center_i,
    input logic [11:0] taper_half_i,
    input logic [ 2:0] taper_shift_i,

    // ADDRESS STAGE
    input logic                       addr_valid_i,
    input logic                       addr_data_i,
    input logic        [BeamIdxW-1:0] addr_beam_i,
    input logic signed [        18:0] addr_base_i,
    input logic        [   DlyAw-1:0] addr_wall_i,

    // OUTPUTS
    output logic               clamp_o,
    output logic [  DlyAw-1:0] rd_addr_o,
    output logic [        3:0] rd_zero_o,
    output logic [ PhaseW-1:0] phase_o,
    output logic [WeightW-1:0] weight_o
);

  localparam int unsigned DelayW = 56;
  localparam int unsigned SlopeW = 41;
  localparam int unsigned IncW = 25;
  localparam int unsigned RoundW = 30;  // d >>> 26, one bit below the 1/16 LSB
  localparam int unsigned SplitW = 22;  // low part of both accumulator adds
  localparam int unsigned DelayHighW = DelayW - SplitW;
  localparam int unsigned SlopeHighW = SlopeW - SplitW;
  localparam int unsigned IncHighW = IncW - SplitW;
  localparam int unsigned MidW = DelayW - RoundW - SplitW;  // d bits between the split and round_q
  localparam int unsigned Delay16W = DlyAw + 4;
  localparam int unsigned DlyMax = DLY_DEPTH - DlyGuard;
  localparam int unsigned Delay16Max = 16 * DlyMax + 15;
  localparam logic signed [RoundW-1:0] RoundHigh = RoundW'(2 * Delay16Max + 1);
  localparam logic signed [RoundW-1:0] RoundLow = '1;
  localparam logic [11:0] Position = 12'(16 * LANE);
  localparam logic signed [13:0] PositionWide = 14'(16 * LANE);
  localparam logic [10:0] TaperFull = 11'd1024;

  localparam logic [BeamIdxW-1:0] LastBeam = BeamIdxW'(NBEAM - 1);

  // An index past NBEAM - 1 reads the last beam.
  function automatic logic [BeamIdxW-1:0] beam_index(input logic [BeamIdxW-1:0] beam);
    return (32'(beam) >= NBEAM) ? LastBeam : beam;
  endfunction

  // APODIZATION
  logic [ApodW-1:0] apod_stage_q [NBEAM];
  logic [ApodW-1:0] apod_active_q[NBEAM];

  always_ff @(posedge clk_i) begin
    if (apod_we_i) begin
      apod_stage_q[apod_beam_i] <= apod_i;
    end
    if (fire_i) begin
      apod_active_q <= apod_stage_q;
    end
  end

  // KNOT PREFETCH
  knot_t knot_next_q[NBEAM];

  always_ff @(posedge clk_i) begin
    if (knot_we_i) begin
      knot_next_q[knot_beam_i] <= knot_i;
    end
  end

  // ACCUMULATE SELECT
  // Every lane registers its own one-hot copy of the stage controls, because one shared copy
  // fanned out to some ten thousand mux inputs. The keep attribute stops synthesis from merging
  // the copies.
  (* keep *)logic [NBEAM-1:0] hold_sel_q;  // accumulators of that beam
  (* keep *)logic [NBEAM-1:0] knot_sel_q;  // knot_next_q of that beam, D_k only
  (* keep *)logic [NBEAM-1:0] slope_sel_q;  // knot_next_q of that beam, slope and increment
  (* keep *)logic             acc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_sel_q  <= '0;
      knot_sel_q  <= '0;
      slope_sel_q <= '0;
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= acc_next_valid_i;
      for (int beam = 0; beam < NBEAM; beam++) begin
        hold_sel_q[beam] <= acc_next_valid_i && 32'(acc_next_beam_i) == beam
            && !acc_next_first_i && !acc_next_load_i;
        knot_sel_q[beam] <= acc_next_valid_i && 32'(acc_next_beam_i) == beam
            && (acc_next_first_i || acc_next_load_i);
        slope_sel_q[beam] <= acc_next_valid_i && 32'(acc_next_beam_i) == beam
            && !acc_next_first_i && acc_next_load_i;
      end
    end
  end

  // SEGMENT ACCUMULATORS
  // The first slot of a record takes D_0 with zero slope and increment, which holds d until P_0.
  logic        [    SplitW-1:0] delay_low_q   [NBEAM];
  logic signed [DelayHighW-1:0] delay_high_q  [NBEAM];
  logic        [    SplitW-1:0] slope_low_q   [NBEAM];
  logic signed [SlopeHighW-1:0] slope_high_q  [NBEAM];
  logic signed [      IncW-1:0] slope_inc_q   [NBEAM];
  logic signed [    DelayW-1:0] delay_cur;
  logic signed [    SlopeW-1:0] slope_cur;
  logic signed [      IncW-1:0] slope_inc_cur;
  logic signed [    RoundW-1:0] round_q;

  always_comb begin
    delay_cur     = '0;
    slope_cur     = '0;
    slope_inc_cur = '0;
    for (int beam = 0; beam < NBEAM; beam++) begin
      delay_cur = delay_cur | ({DelayW{hold_sel_q[beam]}} & {delay_high_q[beam], delay_low_q[beam]})
          | ({DelayW{knot_sel_q[beam]}} & DelayW'({knot_next_q[beam].delay, 25'd0}));
      slope_cur = slope_cur | ({SlopeW{hold_sel_q[beam]}} & {slope_high_q[beam], slope_low_q[beam]})
          | ({SlopeW{slope_sel_q[beam]}} & SlopeW'($signed({knot_next_q[beam].slope, 12'd0})));
      slope_inc_cur = slope_inc_cur | ({IncW{hold_sel_q[beam]}} & slope_inc_q[beam])
          | ({IncW{slope_sel_q[beam]}} & knot_next_q[beam].slope_inc);
    end
  end

  // LOW HALF
  // d += s and s += c are split at bit 22 over two cycles, the low halves in the slot's
  // accumulate cycle and the high halves with the registered carries in the next. This is
  // exact because a beam's next slot comes at least CLK_PER_SAMPLE (2 or more) cycles later.
  logic [SplitW:0] delay_low_sum;
  logic [SplitW:0] slope_low_sum;

  assign delay_low_sum = {1'b0, delay_cur[SplitW-1:0]} + {1'b0, slope_cur[SplitW-1:0]};
  assign slope_low_sum = {1'b0, slope_cur[SplitW-1:0]} + {1'b0, slope_inc_cur[SplitW-1:0]};

  (* keep *)logic        [     NBEAM-1:0] high_sel_q;  // beam whose high halves finish now
  logic                         delay_carry_q;
  logic                         slope_carry_q;
  logic        [      MidW-1:0] delay_mid_q;  // d bits 25:22 of the slot
  logic signed [SlopeHighW-1:0] slope_top_q;  // s bits 40:22 of the slot
  logic signed [  IncHighW-1:0] inc_top_q;  // c bits 24:22 of the slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_sel_q <= '0;
    end else begin
      high_sel_q <= hold_sel_q | knot_sel_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NBEAM; beam++) begin
      if (hold_sel_q[beam] || knot_sel_q[beam]) begin
        delay_low_q[beam] <= delay_low_sum[SplitW-1:0];
        slope_low_q[beam] <= slope_low_sum[SplitW-1:0];
        slope_inc_q[beam] <= slope_inc_cur;
      end
    end
    if (acc_valid_q) begin
      round_q       <= delay_cur[DelayW-1-:RoundW];
      delay_carry_q <= delay_low_sum[SplitW];
      slope_carry_q <= slope_low_sum[SplitW];
      delay_mid_q   <= delay_cur[DelayW-RoundW-1:SplitW];
      slope_top_q   <= slope_cur[SlopeW-1:SplitW];
      inc_top_q     <= slope_inc_cur[IncW-1:SplitW];
    end
  end

  // HIGH HALF
  // round_q and delay_mid_q hold bits 55:22 of the slot's d, which is the high operand.
  logic signed [DelayHighW-1:0] delay_high_sum;
  logic signed [SlopeHighW-1:0] slope_high_sum;

  assign delay_high_sum = {round_q, delay_mid_q} + DelayHighW'(slope_top_q)
      + DelayHighW'(delay_carry_q);
  assign slope_high_sum = slope_top_q + SlopeHighW'(inc_top_q) + SlopeHighW'(slope_carry_q);

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NBEAM; beam++) begin
      if (high_sel_q[beam]) begin
        delay_high_q[beam] <= delay_high_sum;
        slope_high_q[beam] <= slope_high_sum;
      end
    end
  end

  // ROUND AND CLAMP
  logic                below_zero;
  logic                above_max;
  logic [Delay16W-1:0] round_half;
  logic [Delay16W-1:0] delay16;
  logic [Delay16W-1:0] delay16_q;
  logic                clamp_q;

  // Both clamp tests act on d >>> 26 before the rounding add and run beside it.
  assign below_zero = round_q < RoundLow;
  assign above_max  = round_q >= RoundHigh;
  assign round_half = round_q[Delay16W:1] + Delay16W'(round_q[0]);

  always_comb begin
    if (below_zero) begin
      delay16 = '0;
    end else if (above_max) begin
      delay16 = Delay16W'(Delay16Max);
    end else begin
      delay16 = round_half;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_q <= 1'b0;
    end else if (round_valid_i) begin
      clamp_q <= below_zero || above_max;
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_valid_i) begin
      delay16_q <= delay16;
    end
  end

  assign clamp_o = clamp_q;

  // TAPER
  logic signed [13:0] center;
  logic signed [13:0] half;
  logic signed [13:0] edge_near;
  logic signed [13:0] edge_far;
  logic signed [13:0] edge_dist;
  logic        [ 3:0] edge_limit_log2;
  logic        [10:0] taper_cut;
  logic        [10:0] taper_cut_q;

  assign center = $signed(14'(taper_center_i));
  assign half = $signed(14'(taper_half_i));

  // e - h for both signs of 16 i - c_a, picked after the add to keep one adder level.
  assign edge_near = PositionWide - center - half;
  assign edge_far = center - PositionWide - half;
  assign edge_dist = (Position >= taper_center_i) ? edge_near : edge_far;
  assign edge_limit_log2 = 4'd10 - 4'(taper_shift_i);

  // taper_cut is 1024 - tau. The weight stage folds the subtract into its multiply.
  always_comb begin
    if (!taper_enable_i || edge_dist <= 0) begin
      taper_cut = '0;
    end else if (edge_dist >= (14'sd1 <<< edge_limit_log2)) begin
      taper_cut = TaperFull;
    end else begin
      taper_cut = 11'(edge_dist <<< taper_shift_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_valid_i) begin
      taper_cut_q <= taper_cut;
    end
  end

  // TAP ADDRESS AND WEIGHT
  logic        [  DlyAw-1:0] delay_int;
  logic signed [       18:0] tap_first;
  logic        [  ApodW-1:0] apod;
  logic        [       20:0] weight_full;
  logic        [  DlyAw-1:0] rd_addr_q;
  logic        [        3:0] rd_zero_q;
  logic        [ PhaseW-1:0] phase_q;
  logic        [WeightW-1:0] weight_q;

  assign delay_int = delay16_q[Delay16W-1:4];
  assign tap_first = addr_base_i - $signed(19'(delay_int));
  assign apod = apod_active_q[beam_index(addr_beam_i)];
  assign weight_full = {1'b0, apod, 10'd512} - 21'(apod) * 21'(taper_cut_q);

  always_ff @(posedge clk_i) begin
    if (addr_valid_i) begin
      if (addr_data_i) begin
        rd_addr_q <= addr_wall_i - delay_int;
        for (int tap = 0; tap < 4; tap++) begin
          rd_zero_q[tap] <= tap_first < -19'(tap);
        end
        phase_q  <= delay16_q[3:0];
        weight_q <= WeightW'(weight_full >> 10);
      end else begin
        rd_addr_q <= '0;
        rd_zero_q <= '0;
        phase_q   <= '0;
        weight_q  <= '0;
      end
    end
  end

  assign rd_addr_o = rd_addr_q;
  assign rd_zero_o = rd_zero_q;
  assign phase_o   = phase_q;
  assign weight_o  = weight_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(lane_width_a, DlyAw + 4 <= 17 && 16 * LANE < 4096)
  `NPA_ASSERT_INIT(lane_split_a, SplitW < IncW && SplitW < DelayW - RoundW)
  `NPA_ASSERT(delay16_range_a, round_valid_i |=> delay16_q <= Delay16W'(Delay16Max))
  `NPA_ASSERT(taper_range_a, round_valid_i |=> taper_cut_q <= TaperFull)
  `NPA_ASSERT(weight_bound_a,
              addr_valid_i && addr_data_i |-> !weight_full[20] && weight_full[19:10] <= apod)
  `NPA_ASSERT(acc_select_a, $onehot0(hold_sel_q | knot_sel_q)
              && (slope_sel_q & ~knot_sel_q) == '0 && (acc_valid_q == |(hold_sel_q | knot_sel_q)))
  // With NBEAM = 1 an early strobe issues one beam's slots back to back, and that record's
  // content is not specified.
  `NPA_ASSERT(high_half_free_a, $onehot0(high_sel_q)
              && (NBEAM == 1 || (high_sel_q & (hold_sel_q | knot_sel_q)) == '0))
  `NPA_ASSERT_KNOWN(clamp_known_a, clamp_q)
  `NPA_COVER(clamp_low_c, round_valid_i && below_zero)
  `NPA_COVER(clamp_high_c, round_valid_i && above_max)
  `NPA_COVER(taper_edge_c, round_valid_i && taper_cut != '0 && taper_cut != TaperFull)

endmodule
