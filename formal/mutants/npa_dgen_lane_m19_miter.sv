// Two copies of one delay generator lane whose data flags differ only while the address stage is idle.

// The miter checks replace the second lane by a faulty copy named in NPA_MUTANT. The proofs leave
// it unset, so both lanes are the original.
`ifndef NPA_MUTANT
`define NPA_MUTANT npa_dgen_lane
`endif

module npa_dgen_lane_m19_miter
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM     = 4,
    parameter int unsigned DLY_DEPTH = 1024,
    parameter int unsigned LANE      = 0,

    localparam int unsigned BeamIdxW = (NBEAM > 1) ? $clog2(NBEAM) : 1,
    localparam int unsigned DlyAw    = $clog2(DLY_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       apod_we_i,
    input logic        [BeamIdxW-1:0] apod_beam_i,
    input logic        [   ApodW-1:0] apod_i,
    input logic                       fire_i,
    input logic                       knot_we_i,
    input logic        [BeamIdxW-1:0] knot_beam_i,
    input knot_t                      knot_i,
    input logic                       acc_next_valid_i,
    input logic        [BeamIdxW-1:0] acc_next_beam_i,
    input logic                       acc_next_first_i,
    input logic                       acc_next_load_i,
    input logic                       round_valid_i,
    input logic                       taper_enable_i,
    input logic        [        11:0] taper_center_i,
    input logic        [        11:0] taper_half_i,
    input logic        [         2:0] taper_shift_i,
    input logic                       addr_valid_i,
    input logic                       original_data_i,
    input logic                       mutant_data_i,
    input logic        [BeamIdxW-1:0] addr_beam_i,
    input logic signed [        18:0] addr_base_i,
    input logic        [   DlyAw-1:0] addr_wall_i
);

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // DATA FLAG
  // The delay generator proof (npa_dgen_m19_miter) shows that both copies give each lane the
  // same inputs, and the same data flag whenever the address stage is valid.
  always_comb begin
    assume (!addr_valid_i || original_data_i == mutant_data_i);
  end

  // LANE PAIR
  logic               original_clamp;
  logic               mutant_clamp;
  logic [  DlyAw-1:0] original_rd_addr;
  logic [  DlyAw-1:0] mutant_rd_addr;
  logic [        3:0] original_rd_zero;
  logic [        3:0] mutant_rd_zero;
  logic [ PhaseW-1:0] original_phase;
  logic [ PhaseW-1:0] mutant_phase;
  logic [WeightW-1:0] original_weight;
  logic [WeightW-1:0] mutant_weight;

  npa_dgen_lane #(
      .NBEAM    (NBEAM),
      .DLY_DEPTH(DLY_DEPTH),
      .LANE     (LANE)
  ) u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apod_we_i       (apod_we_i),
      .apod_beam_i     (apod_beam_i),
      .apod_i          (apod_i),
      .fire_i          (fire_i),
      .knot_we_i       (knot_we_i),
      .knot_beam_i     (knot_beam_i),
      .knot_i          (knot_i),
      .acc_next_valid_i(acc_next_valid_i),
      .acc_next_beam_i (acc_next_beam_i),
      .acc_next_first_i(acc_next_first_i),
      .acc_next_load_i (acc_next_load_i),
      .round_valid_i   (round_valid_i),
      .taper_enable_i  (taper_enable_i),
      .taper_center_i  (taper_center_i),
      .taper_half_i    (taper_half_i),
      .taper_shift_i   (taper_shift_i),
      .addr_valid_i    (addr_valid_i),
      .addr_data_i     (original_data_i),
      .addr_beam_i     (addr_beam_i),
      .addr_base_i     (addr_base_i),
      .addr_wall_i     (addr_wall_i),
      .clamp_o         (original_clamp),
      .rd_addr_o       (original_rd_addr),
      .rd_zero_o       (original_rd_zero),
      .phase_o         (original_phase),
      .weight_o        (original_weight)
  );

  `NPA_MUTANT #(
      .NBEAM    (NBEAM),
      .DLY_DEPTH(DLY_DEPTH),
      .LANE     (LANE)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apod_we_i       (apod_we_i),
      .apod_beam_i     (apod_beam_i),
      .apod_i          (apod_i),
      .fire_i          (fire_i),
      .knot_we_i       (knot_we_i),
      .knot_beam_i     (knot_beam_i),
      .knot_i          (knot_i),
      .acc_next_valid_i(acc_next_valid_i),
      .acc_next_beam_i (acc_next_beam_i),
      .acc_next_first_i(acc_next_first_i),
      .acc_next_load_i (acc_next_load_i),
      .round_valid_i   (round_valid_i),
      .taper_enable_i  (taper_enable_i),
      .taper_center_i  (taper_center_i),
      .taper_half_i    (taper_half_i),
      .taper_shift_i   (taper_shift_i),
      .addr_valid_i    (addr_valid_i),
      .addr_data_i     (mutant_data_i),
      .addr_beam_i     (addr_beam_i),
      .addr_base_i     (addr_base_i),
      .addr_wall_i     (addr_wall_i),
      .clamp_o         (mutant_clamp),
      .rd_addr_o       (mutant_rd_addr),
      .rd_zero_o       (mutant_rd_zero),
      .phase_o         (mutant_phase),
      .weight_o        (mutant_weight)
  );

  // EQUAL OUTPUTS
  always_comb begin
    assert (original_clamp == mutant_clamp && original_rd_addr == mutant_rd_addr
        && original_rd_zero == mutant_rd_zero && original_phase == mutant_phase
        && original_weight == mutant_weight);
  end

endmodule
