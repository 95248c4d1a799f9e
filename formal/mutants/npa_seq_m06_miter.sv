// Miter of npa_seq against its mutant m06, with every output compared from reset.
module npa_seq_m06_miter
  import npa_pkg::*;
#(
    parameter int unsigned NCH = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM = 4,
    parameter int unsigned NLAW = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input settings_t settings_i,
    input sweep_cfg_t sweep_i,
    input logic trig_ext_en_i,
    input logic single_sweep_i,
    input logic trig_out_en_i,
    input logic [31:0] prf_period_i,
    input logic [31:0] wdog_cycles_i,
    input logic cmd_arm_i,
    input logic cmd_disarm_i,
    input logic cmd_abort_i,
    input logic cfg_hold_i,
    input logic trig_i,
    input logic strobe_i,
    input logic [WallW-1:0] wall_i,
    input logic ovr_strobe_i,
    input seq_entry_t seq_rd_data_i,
    input logic [HeaderW-1:0] hdr_rd_data_i,
    input logic [NCH-1:0][31:0] txap_rd_data_i
);

  // OUTPUTS OF BOTH COPIES
  logic original_boundary;
  logic mutant_boundary;
  logic original_trig;
  logic mutant_trig;
  logic original_seq_rd_valid;
  logic mutant_seq_rd_valid;
  logic [LawW-1:0] original_seq_rd_addr;
  logic [LawW-1:0] mutant_seq_rd_addr;
  logic original_hdr_rd_valid;
  logic mutant_hdr_rd_valid;
  logic [LawW-1:0] original_hdr_rd_law;
  logic [LawW-1:0] mutant_hdr_rd_law;
  logic original_txap_rd_valid;
  logic mutant_txap_rd_valid;
  logic [LawW-1:0] original_txap_rd_law;
  logic [LawW-1:0] mutant_txap_rd_law;
  logic original_setup_start;
  logic mutant_setup_start;
  logic [MaxNbeam-1:0][LawW-1:0] original_setup_rx_law;
  logic [MaxNbeam-1:0][LawW-1:0] mutant_setup_rx_law;
  logic original_setup_hdr_valid;
  logic mutant_setup_hdr_valid;
  logic [BeamW-1:0] original_setup_hdr_beam;
  logic [BeamW-1:0] mutant_setup_hdr_beam;
  law_header_t original_setup_hdr;
  law_header_t mutant_setup_hdr;
  logic original_setup_txap_valid;
  logic mutant_setup_txap_valid;
  logic original_setup_txap_tx;
  logic mutant_setup_txap_tx;
  logic [BeamW-1:0] original_setup_txap_beam;
  logic [BeamW-1:0] mutant_setup_txap_beam;
  logic [NCH-1:0][31:0] original_setup_txap;
  logic [NCH-1:0][31:0] mutant_setup_txap;
  logic original_desc_valid;
  logic mutant_desc_valid;
  rec_desc_t original_desc;
  rec_desc_t mutant_desc;
  logic original_fire;
  logic mutant_fire;
  logic [WallW-1:0] original_fire_wall;
  logic [WallW-1:0] mutant_fire_wall;
  logic original_slot_valid;
  logic mutant_slot_valid;
  slot_tag_t original_slot_tag;
  slot_tag_t mutant_slot_tag;
  seq_state_e original_state;
  seq_state_e mutant_state;
  logic original_armed;
  logic mutant_armed;
  logic [15:0] original_pos;
  logic [15:0] mutant_pos;
  logic original_ev_overrun;
  logic mutant_ev_overrun;
  logic original_ev_shot;
  logic mutant_ev_shot;
  logic original_ev_skip_bank;
  logic mutant_ev_skip_bank;
  logic original_ev_skip_split;
  logic mutant_ev_skip_split;
  logic original_ev_arm_refused;
  logic mutant_ev_arm_refused;
  logic original_ev_wdog;
  logic mutant_ev_wdog;
  logic original_ev_abort_end;
  logic mutant_ev_abort_end;

  npa_seq #(
      .NCH(NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM(NBEAM),
      .NLAW(NLAW)
  ) u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .settings_i(settings_i),
      .sweep_i(sweep_i),
      .trig_ext_en_i(trig_ext_en_i),
      .single_sweep_i(single_sweep_i),
      .trig_out_en_i(trig_out_en_i),
      .prf_period_i(prf_period_i),
      .wdog_cycles_i(wdog_cycles_i),
      .cmd_arm_i(cmd_arm_i),
      .cmd_disarm_i(cmd_disarm_i),
      .cmd_abort_i(cmd_abort_i),
      .cfg_hold_i(cfg_hold_i),
      .trig_i(trig_i),
      .strobe_i(strobe_i),
      .wall_i(wall_i),
      .ovr_strobe_i(ovr_strobe_i),
      .seq_rd_data_i(seq_rd_data_i),
      .hdr_rd_data_i(hdr_rd_data_i),
      .txap_rd_data_i(txap_rd_data_i),
      .boundary_o(original_boundary),
      .trig_o(original_trig),
      .seq_rd_valid_o(original_seq_rd_valid),
      .seq_rd_addr_o(original_seq_rd_addr),
      .hdr_rd_valid_o(original_hdr_rd_valid),
      .hdr_rd_law_o(original_hdr_rd_law),
      .txap_rd_valid_o(original_txap_rd_valid),
      .txap_rd_law_o(original_txap_rd_law),
      .setup_start_o(original_setup_start),
      .setup_rx_law_o(original_setup_rx_law),
      .setup_hdr_valid_o(original_setup_hdr_valid),
      .setup_hdr_beam_o(original_setup_hdr_beam),
      .setup_hdr_o(original_setup_hdr),
      .setup_txap_valid_o(original_setup_txap_valid),
      .setup_txap_tx_o(original_setup_txap_tx),
      .setup_txap_beam_o(original_setup_txap_beam),
      .setup_txap_o(original_setup_txap),
      .desc_valid_o(original_desc_valid),
      .desc_o(original_desc),
      .fire_o(original_fire),
      .fire_wall_o(original_fire_wall),
      .slot_valid_o(original_slot_valid),
      .slot_tag_o(original_slot_tag),
      .state_o(original_state),
      .armed_o(original_armed),
      .pos_o(original_pos),
      .ev_overrun_o(original_ev_overrun),
      .ev_shot_o(original_ev_shot),
      .ev_skip_bank_o(original_ev_skip_bank),
      .ev_skip_split_o(original_ev_skip_split),
      .ev_arm_refused_o(original_ev_arm_refused),
      .ev_wdog_o(original_ev_wdog),
      .ev_abort_end_o(original_ev_abort_end)
  );

  npa_seq_m06 #(
      .NCH(NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM(NBEAM),
      .NLAW(NLAW)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .settings_i(settings_i),
      .sweep_i(sweep_i),
      .trig_ext_en_i(trig_ext_en_i),
      .single_sweep_i(single_sweep_i),
      .trig_out_en_i(trig_out_en_i),
      .prf_period_i(prf_period_i),
      .wdog_cycles_i(wdog_cycles_i),
      .cmd_arm_i(cmd_arm_i),
      .cmd_disarm_i(cmd_disarm_i),
      .cmd_abort_i(cmd_abort_i),
      .cfg_hold_i(cfg_hold_i),
      .trig_i(trig_i),
      .strobe_i(strobe_i),
      .wall_i(wall_i),
      .ovr_strobe_i(ovr_strobe_i),
      .seq_rd_data_i(seq_rd_data_i),
      .hdr_rd_data_i(hdr_rd_data_i),
      .txap_rd_data_i(txap_rd_data_i),
      .boundary_o(mutant_boundary),
      .trig_o(mutant_trig),
      .seq_rd_valid_o(mutant_seq_rd_valid),
      .seq_rd_addr_o(mutant_seq_rd_addr),
      .hdr_rd_valid_o(mutant_hdr_rd_valid),
      .hdr_rd_law_o(mutant_hdr_rd_law),
      .txap_rd_valid_o(mutant_txap_rd_valid),
      .txap_rd_law_o(mutant_txap_rd_law),
      .setup_start_o(mutant_setup_start),
      .setup_rx_law_o(mutant_setup_rx_law),
      .setup_hdr_valid_o(mutant_setup_hdr_valid),
      .setup_hdr_beam_o(mutant_setup_hdr_beam),
      .setup_hdr_o(mutant_setup_hdr),
      .setup_txap_valid_o(mutant_setup_txap_valid),
      .setup_txap_tx_o(mutant_setup_txap_tx),
      .setup_txap_beam_o(mutant_setup_txap_beam),
      .setup_txap_o(mutant_setup_txap),
      .desc_valid_o(mutant_desc_valid),
      .desc_o(mutant_desc),
      .fire_o(mutant_fire),
      .fire_wall_o(mutant_fire_wall),
      .slot_valid_o(mutant_slot_valid),
      .slot_tag_o(mutant_slot_tag),
      .state_o(mutant_state),
      .armed_o(mutant_armed),
      .pos_o(mutant_pos),
      .ev_overrun_o(mutant_ev_overrun),
      .ev_shot_o(mutant_ev_shot),
      .ev_skip_bank_o(mutant_ev_skip_bank),
      .ev_skip_split_o(mutant_ev_skip_split),
      .ev_arm_refused_o(mutant_ev_arm_refused),
      .ev_wdog_o(mutant_ev_wdog),
      .ev_abort_end_o(mutant_ev_abort_end)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // EQUAL OUTPUTS
  logic [32:0] same;

  assign same[0]  = original_boundary == mutant_boundary;
  assign same[1]  = original_trig == mutant_trig;
  assign same[2]  = original_seq_rd_valid == mutant_seq_rd_valid;
  assign same[3]  = original_seq_rd_addr == mutant_seq_rd_addr;
  assign same[4]  = original_hdr_rd_valid == mutant_hdr_rd_valid;
  assign same[5]  = original_hdr_rd_law == mutant_hdr_rd_law;
  assign same[6]  = original_txap_rd_valid == mutant_txap_rd_valid;
  assign same[7]  = original_txap_rd_law == mutant_txap_rd_law;
  assign same[8]  = original_setup_start == mutant_setup_start;
  assign same[9]  = original_setup_rx_law == mutant_setup_rx_law;
  assign same[10] = original_setup_hdr_valid == mutant_setup_hdr_valid;
  assign same[11] = original_setup_hdr_beam == mutant_setup_hdr_beam;
  assign same[12] = original_setup_hdr == mutant_setup_hdr;
  assign same[13] = original_setup_txap_valid == mutant_setup_txap_valid;
  assign same[14] = original_setup_txap_tx == mutant_setup_txap_tx;
  assign same[15] = original_setup_txap_beam == mutant_setup_txap_beam;
  assign same[16] = original_setup_txap == mutant_setup_txap;
  assign same[17] = original_desc_valid == mutant_desc_valid;
  assign same[18] = original_desc == mutant_desc;
  assign same[19] = original_fire == mutant_fire;
  assign same[20] = original_fire_wall == mutant_fire_wall;
  assign same[21] = original_slot_valid == mutant_slot_valid;
  assign same[22] = original_slot_tag == mutant_slot_tag;
  assign same[23] = original_state == mutant_state;
  assign same[24] = original_armed == mutant_armed;
  assign same[25] = original_pos == mutant_pos;
  assign same[26] = original_ev_overrun == mutant_ev_overrun;
  assign same[27] = original_ev_shot == mutant_ev_shot;
  assign same[28] = original_ev_skip_bank == mutant_ev_skip_bank;
  assign same[29] = original_ev_skip_split == mutant_ev_skip_split;
  assign same[30] = original_ev_arm_refused == mutant_ev_arm_refused;
  assign same[31] = original_ev_wdog == mutant_ev_wdog;
  assign same[32] = original_ev_abort_end == mutant_ev_abort_end;

  always_comb begin
    assert (&same);
  end

endmodule
