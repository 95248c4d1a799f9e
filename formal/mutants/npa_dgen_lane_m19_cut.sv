// Cut delay generator lane for the m19 miter, driven by the miter's shared lane outputs.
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

  // The same lane of both copies reads the same free outputs at the top of the miter.
  assign clamp_o   = npa_dgen_m19_miter.lane_clamp_i[LANE];
  assign rd_addr_o = npa_dgen_m19_miter.lane_rd_addr_i[LANE];
  assign rd_zero_o = npa_dgen_m19_miter.lane_rd_zero_i[LANE];
  assign phase_o   = npa_dgen_m19_miter.lane_phase_i[LANE];
  assign weight_o  = npa_dgen_m19_miter.lane_weight_i[LANE];

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, apod_we_i, apod_beam_i, apod_i, fire_i, knot_we_i,
                           knot_beam_i, knot_i, acc_next_valid_i, acc_next_beam_i,
                           acc_next_first_i, acc_next_load_i, round_valid_i, taper_enable_i,
                           taper_center_i, taper_half_i, taper_shift_i, addr_valid_i,
                           addr_data_i, addr_beam_i, addr_base_i, addr_wall_i};

endmodule
