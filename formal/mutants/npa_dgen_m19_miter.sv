// Miter of npa_dgen against its mutant m19 with the lanes cut, comparing every output and lane input.
module npa_dgen_m19_miter
  import npa_pkg::*;
#(
    parameter int unsigned NCH = 64,
    parameter int unsigned NBEAM = 4,
    parameter int unsigned DLY_DEPTH = 1024,
    parameter int unsigned NLAW = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [15:0] start_delay_i,
    input logic setup_start_i,
    input logic [MaxNbeam-1:0][LawW-1:0] setup_rx_law_i,
    input logic setup_hdr_valid_i,
    input logic [BeamW-1:0] setup_hdr_beam_i,
    input law_header_t setup_hdr_i,
    input logic setup_txap_valid_i,
    input logic setup_txap_tx_i,
    input logic [BeamW-1:0] setup_txap_beam_i,
    input logic [NCH-1:0][31:0] setup_txap_i,
    input logic fire_i,
    input logic [WallW-1:0] fire_wall_i,
    input logic [NCH-1:0][63:0] knot_rd_data_i,
    input logic slot_valid_i,
    input slot_tag_t slot_tag_i,

    // CUT LANE OUTPUTS, SHARED BY BOTH COPIES
    input logic [NCH-1:0] lane_clamp_i,
    input logic [NCH-1:0][$clog2(DLY_DEPTH)-1:0] lane_rd_addr_i,
    input logic [NCH-1:0][3:0] lane_rd_zero_i,
    input logic [NCH-1:0][PhaseW-1:0] lane_phase_i,
    input logic [NCH-1:0][WeightW-1:0] lane_weight_i
);

  // OUTPUTS OF BOTH COPIES
  logic original_knot_rd_valid;
  logic mutant_knot_rd_valid;
  logic [LawW-1:0] original_knot_rd_law;
  logic [LawW-1:0] mutant_knot_rd_law;
  logic [KnotIdxW-1:0] original_knot_rd_idx;
  logic [KnotIdxW-1:0] mutant_knot_rd_idx;
  logic original_rd_valid;
  logic mutant_rd_valid;
  logic [NCH-1:0][$clog2(DLY_DEPTH)-1:0] original_rd_addr;
  logic [NCH-1:0][$clog2(DLY_DEPTH)-1:0] mutant_rd_addr;
  logic [NCH-1:0][3:0] original_rd_zero;
  logic [NCH-1:0][3:0] mutant_rd_zero;
  logic original_dg_valid;
  logic mutant_dg_valid;
  slot_tag_t original_dg_tag;
  slot_tag_t mutant_dg_tag;
  logic [NCH-1:0][PhaseW-1:0] original_dg_phase;
  logic [NCH-1:0][PhaseW-1:0] mutant_dg_phase;
  logic [NCH-1:0][WeightW-1:0] original_dg_weight;
  logic [NCH-1:0][WeightW-1:0] mutant_dg_weight;
  logic original_ev_clamp;
  logic mutant_ev_clamp;

  npa_dgen #(
      .NCH(NCH),
      .NBEAM(NBEAM),
      .DLY_DEPTH(DLY_DEPTH),
      .NLAW(NLAW)
  ) u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_delay_i(start_delay_i),
      .setup_start_i(setup_start_i),
      .setup_rx_law_i(setup_rx_law_i),
      .setup_hdr_valid_i(setup_hdr_valid_i),
      .setup_hdr_beam_i(setup_hdr_beam_i),
      .setup_hdr_i(setup_hdr_i),
      .setup_txap_valid_i(setup_txap_valid_i),
      .setup_txap_tx_i(setup_txap_tx_i),
      .setup_txap_beam_i(setup_txap_beam_i),
      .setup_txap_i(setup_txap_i),
      .fire_i(fire_i),
      .fire_wall_i(fire_wall_i),
      .knot_rd_data_i(knot_rd_data_i),
      .slot_valid_i(slot_valid_i),
      .slot_tag_i(slot_tag_i),
      .knot_rd_valid_o(original_knot_rd_valid),
      .knot_rd_law_o(original_knot_rd_law),
      .knot_rd_idx_o(original_knot_rd_idx),
      .rd_valid_o(original_rd_valid),
      .rd_addr_o(original_rd_addr),
      .rd_zero_o(original_rd_zero),
      .dg_valid_o(original_dg_valid),
      .dg_tag_o(original_dg_tag),
      .dg_phase_o(original_dg_phase),
      .dg_weight_o(original_dg_weight),
      .ev_clamp_o(original_ev_clamp)
  );

  npa_dgen_m19 #(
      .NCH(NCH),
      .NBEAM(NBEAM),
      .DLY_DEPTH(DLY_DEPTH),
      .NLAW(NLAW)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_delay_i(start_delay_i),
      .setup_start_i(setup_start_i),
      .setup_rx_law_i(setup_rx_law_i),
      .setup_hdr_valid_i(setup_hdr_valid_i),
      .setup_hdr_beam_i(setup_hdr_beam_i),
      .setup_hdr_i(setup_hdr_i),
      .setup_txap_valid_i(setup_txap_valid_i),
      .setup_txap_tx_i(setup_txap_tx_i),
      .setup_txap_beam_i(setup_txap_beam_i),
      .setup_txap_i(setup_txap_i),
      .fire_i(fire_i),
      .fire_wall_i(fire_wall_i),
      .knot_rd_data_i(knot_rd_data_i),
      .slot_valid_i(slot_valid_i),
      .slot_tag_i(slot_tag_i),
      .knot_rd_valid_o(mutant_knot_rd_valid),
      .knot_rd_law_o(mutant_knot_rd_law),
      .knot_rd_idx_o(mutant_knot_rd_idx),
      .rd_valid_o(mutant_rd_valid),
      .rd_addr_o(mutant_rd_addr),
      .rd_zero_o(mutant_rd_zero),
      .dg_valid_o(mutant_dg_valid),
      .dg_tag_o(mutant_dg_tag),
      .dg_phase_o(mutant_dg_phase),
      .dg_weight_o(mutant_dg_weight),
      .ev_clamp_o(mutant_ev_clamp)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // EQUAL LANE INPUTS
  // The lanes are cut at their ports. The lane proof (npa_dgen_lane_m19_miter) shows that a lane
  // gives the same outputs for inputs that are equal but for a data flag under a low valid flag,
  // which is what this miter checks at every lane.
  logic [NCH-1:0] same_lane;

  for (genvar lane = 0; lane < NCH; lane++) begin : g_lane_check
    assign same_lane[lane] =
        u_original.g_lane[lane].u_lane.apod_we_i == u_mutant.g_lane[lane].u_lane.apod_we_i
        && u_original.g_lane[lane].u_lane.apod_beam_i == u_mutant.g_lane[lane].u_lane.apod_beam_i
        && u_original.g_lane[lane].u_lane.apod_i == u_mutant.g_lane[lane].u_lane.apod_i
        && u_original.g_lane[lane].u_lane.fire_i == u_mutant.g_lane[lane].u_lane.fire_i
        && u_original.g_lane[lane].u_lane.knot_we_i == u_mutant.g_lane[lane].u_lane.knot_we_i
        && u_original.g_lane[lane].u_lane.knot_beam_i == u_mutant.g_lane[lane].u_lane.knot_beam_i
        && u_original.g_lane[lane].u_lane.knot_i == u_mutant.g_lane[lane].u_lane.knot_i
        && u_original.g_lane[lane].u_lane.acc_next_valid_i
            == u_mutant.g_lane[lane].u_lane.acc_next_valid_i
        && u_original.g_lane[lane].u_lane.acc_next_beam_i
            == u_mutant.g_lane[lane].u_lane.acc_next_beam_i
        && u_original.g_lane[lane].u_lane.acc_next_first_i
            == u_mutant.g_lane[lane].u_lane.acc_next_first_i
        && u_original.g_lane[lane].u_lane.acc_next_load_i
            == u_mutant.g_lane[lane].u_lane.acc_next_load_i
        && u_original.g_lane[lane].u_lane.round_valid_i
            == u_mutant.g_lane[lane].u_lane.round_valid_i
        && u_original.g_lane[lane].u_lane.taper_enable_i
            == u_mutant.g_lane[lane].u_lane.taper_enable_i
        && u_original.g_lane[lane].u_lane.taper_center_i
            == u_mutant.g_lane[lane].u_lane.taper_center_i
        && u_original.g_lane[lane].u_lane.taper_half_i
            == u_mutant.g_lane[lane].u_lane.taper_half_i
        && u_original.g_lane[lane].u_lane.taper_shift_i
            == u_mutant.g_lane[lane].u_lane.taper_shift_i
        && u_original.g_lane[lane].u_lane.addr_valid_i
            == u_mutant.g_lane[lane].u_lane.addr_valid_i
        && (!u_original.g_lane[lane].u_lane.addr_valid_i
            || u_original.g_lane[lane].u_lane.addr_data_i
            == u_mutant.g_lane[lane].u_lane.addr_data_i)
        && u_original.g_lane[lane].u_lane.addr_beam_i == u_mutant.g_lane[lane].u_lane.addr_beam_i
        && u_original.g_lane[lane].u_lane.addr_base_i == u_mutant.g_lane[lane].u_lane.addr_base_i
        && u_original.g_lane[lane].u_lane.addr_wall_i == u_mutant.g_lane[lane].u_lane.addr_wall_i;
  end

  // EQUAL OUTPUTS
  logic [11:0] same;

  assign same[0]  = original_knot_rd_valid == mutant_knot_rd_valid;
  assign same[1]  = original_knot_rd_law == mutant_knot_rd_law;
  assign same[2]  = original_knot_rd_idx == mutant_knot_rd_idx;
  assign same[3]  = original_rd_valid == mutant_rd_valid;
  assign same[4]  = original_rd_addr == mutant_rd_addr;
  assign same[5]  = original_rd_zero == mutant_rd_zero;
  assign same[6]  = original_dg_valid == mutant_dg_valid;
  assign same[7]  = original_dg_tag == mutant_dg_tag;
  assign same[8]  = original_dg_phase == mutant_dg_phase;
  assign same[9]  = original_dg_weight == mutant_dg_weight;
  assign same[10] = original_ev_clamp == mutant_ev_clamp;
  assign same[11] = &same_lane;

  always_comb begin
    assert (&same);
  end

endmodule
