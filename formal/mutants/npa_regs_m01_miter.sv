// Miter of npa_regs against its mutant m01, with every output compared from reset.
module npa_regs_m01_miter
  import npa_pkg::*;
#(
    parameter int unsigned NCH = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM = 4,
    parameter int unsigned ADC_W = 12,
    parameter int unsigned DLY_DEPTH = 1024,
    parameter int unsigned NLAW = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AxiAw-1:0] s_axil_awaddr_i,
    input logic s_axil_awvalid_i,
    input logic [AxiDw-1:0] s_axil_wdata_i,
    input logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_bready_i,
    input logic [AxiAw-1:0] s_axil_araddr_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_rready_i,
    input logic seq_boundary_i,
    input logic pipe_idle_i,
    input logic seq_rd_valid_i,
    input logic [LawW-1:0] seq_rd_addr_i,
    input logic hdr_rd_valid_i,
    input logic [LawW-1:0] hdr_rd_law_i,
    input logic txap_rd_valid_i,
    input logic [LawW-1:0] txap_rd_law_i,
    input logic knot_rd_valid_i,
    input logic [LawW-1:0] knot_rd_law_i,
    input logic [KnotIdxW-1:0] knot_rd_idx_i,
    input seq_state_e seq_state_i,
    input logic seq_armed_i,
    input logic [15:0] seq_pos_i,
    input logic ev_overrun_i,
    input logic ev_shot_i,
    input logic ev_skip_bank_i,
    input logic ev_skip_split_i,
    input logic ev_arm_refused_i,
    input logic ev_wdog_i,
    input logic ev_abort_end_i,
    input logic ev_strobe_err_i,
    input logic [NCH-1:0] ovr_ch_i,
    input logic ev_clamp_i,
    input logic ev_tx_cut_i,
    input logic ev_trunc_i,
    input logic ev_lost_i,
    input logic ev_gate_drop_i,
    input logic ev_sweep_end_i
);

  // OUTPUTS OF BOTH COPIES
  logic original_s_axil_awready;
  logic mutant_s_axil_awready;
  logic original_s_axil_wready;
  logic mutant_s_axil_wready;
  logic [1:0] original_s_axil_bresp;
  logic [1:0] mutant_s_axil_bresp;
  logic original_s_axil_bvalid;
  logic mutant_s_axil_bvalid;
  logic original_s_axil_arready;
  logic mutant_s_axil_arready;
  logic [AxiDw-1:0] original_s_axil_rdata;
  logic [AxiDw-1:0] mutant_s_axil_rdata;
  logic [1:0] original_s_axil_rresp;
  logic [1:0] mutant_s_axil_rresp;
  logic original_s_axil_rvalid;
  logic mutant_s_axil_rvalid;
  settings_t original_settings;
  settings_t mutant_settings;
  sweep_cfg_t original_sweep;
  sweep_cfg_t mutant_sweep;
  logic [FirHalf-1:0][CoefW-1:0] original_fir_a;
  logic [FirHalf-1:0][CoefW-1:0] mutant_fir_a;
  logic [FirHalf-1:0][CoefW-1:0] original_fir_b;
  logic [FirHalf-1:0][CoefW-1:0] mutant_fir_b;
  logic [HilCoefs-1:0][CoefW-1:0] original_hilbert;
  logic [HilCoefs-1:0][CoefW-1:0] mutant_hilbert;
  tcg_point_t [TcgPoints-1:0] original_tcg;
  tcg_point_t [TcgPoints-1:0] mutant_tcg;
  logic [NCH-1:0][15:0] original_gain_trim;
  logic [NCH-1:0][15:0] mutant_gain_trim;
  logic original_trig_ext_en;
  logic mutant_trig_ext_en;
  logic original_single_sweep;
  logic mutant_single_sweep;
  logic original_trig_out_en;
  logic mutant_trig_out_en;
  logic [31:0] original_prf_period;
  logic [31:0] mutant_prf_period;
  logic [31:0] original_wdog_cycles;
  logic [31:0] mutant_wdog_cycles;
  logic original_cmd_arm;
  logic mutant_cmd_arm;
  logic original_cmd_disarm;
  logic mutant_cmd_disarm;
  logic original_cmd_abort;
  logic mutant_cmd_abort;
  logic original_cfg_hold;
  logic mutant_cfg_hold;
  seq_entry_t original_seq_rd_data;
  seq_entry_t mutant_seq_rd_data;
  logic [HeaderW-1:0] original_hdr_rd_data;
  logic [HeaderW-1:0] mutant_hdr_rd_data;
  logic [NCH-1:0][31:0] original_txap_rd_data;
  logic [NCH-1:0][31:0] mutant_txap_rd_data;
  logic [NCH-1:0][63:0] original_knot_rd_data;
  logic [NCH-1:0][63:0] mutant_knot_rd_data;
  logic original_irq;
  logic mutant_irq;

  npa_regs #(
      .NCH(NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM(NBEAM),
      .ADC_W(ADC_W),
      .DLY_DEPTH(DLY_DEPTH),
      .NLAW(NLAW)
  ) u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_rready_i(s_axil_rready_i),
      .seq_boundary_i(seq_boundary_i),
      .pipe_idle_i(pipe_idle_i),
      .seq_rd_valid_i(seq_rd_valid_i),
      .seq_rd_addr_i(seq_rd_addr_i),
      .hdr_rd_valid_i(hdr_rd_valid_i),
      .hdr_rd_law_i(hdr_rd_law_i),
      .txap_rd_valid_i(txap_rd_valid_i),
      .txap_rd_law_i(txap_rd_law_i),
      .knot_rd_valid_i(knot_rd_valid_i),
      .knot_rd_law_i(knot_rd_law_i),
      .knot_rd_idx_i(knot_rd_idx_i),
      .seq_state_i(seq_state_i),
      .seq_armed_i(seq_armed_i),
      .seq_pos_i(seq_pos_i),
      .ev_overrun_i(ev_overrun_i),
      .ev_shot_i(ev_shot_i),
      .ev_skip_bank_i(ev_skip_bank_i),
      .ev_skip_split_i(ev_skip_split_i),
      .ev_arm_refused_i(ev_arm_refused_i),
      .ev_wdog_i(ev_wdog_i),
      .ev_abort_end_i(ev_abort_end_i),
      .ev_strobe_err_i(ev_strobe_err_i),
      .ovr_ch_i(ovr_ch_i),
      .ev_clamp_i(ev_clamp_i),
      .ev_tx_cut_i(ev_tx_cut_i),
      .ev_trunc_i(ev_trunc_i),
      .ev_lost_i(ev_lost_i),
      .ev_gate_drop_i(ev_gate_drop_i),
      .ev_sweep_end_i(ev_sweep_end_i),
      .s_axil_awready_o(original_s_axil_awready),
      .s_axil_wready_o(original_s_axil_wready),
      .s_axil_bresp_o(original_s_axil_bresp),
      .s_axil_bvalid_o(original_s_axil_bvalid),
      .s_axil_arready_o(original_s_axil_arready),
      .s_axil_rdata_o(original_s_axil_rdata),
      .s_axil_rresp_o(original_s_axil_rresp),
      .s_axil_rvalid_o(original_s_axil_rvalid),
      .settings_o(original_settings),
      .sweep_o(original_sweep),
      .fir_a_o(original_fir_a),
      .fir_b_o(original_fir_b),
      .hilbert_o(original_hilbert),
      .tcg_o(original_tcg),
      .gain_trim_o(original_gain_trim),
      .trig_ext_en_o(original_trig_ext_en),
      .single_sweep_o(original_single_sweep),
      .trig_out_en_o(original_trig_out_en),
      .prf_period_o(original_prf_period),
      .wdog_cycles_o(original_wdog_cycles),
      .cmd_arm_o(original_cmd_arm),
      .cmd_disarm_o(original_cmd_disarm),
      .cmd_abort_o(original_cmd_abort),
      .cfg_hold_o(original_cfg_hold),
      .seq_rd_data_o(original_seq_rd_data),
      .hdr_rd_data_o(original_hdr_rd_data),
      .txap_rd_data_o(original_txap_rd_data),
      .knot_rd_data_o(original_knot_rd_data),
      .irq_o(original_irq)
  );

  npa_regs_m01 #(
      .NCH(NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM(NBEAM),
      .ADC_W(ADC_W),
      .DLY_DEPTH(DLY_DEPTH),
      .NLAW(NLAW)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_rready_i(s_axil_rready_i),
      .seq_boundary_i(seq_boundary_i),
      .pipe_idle_i(pipe_idle_i),
      .seq_rd_valid_i(seq_rd_valid_i),
      .seq_rd_addr_i(seq_rd_addr_i),
      .hdr_rd_valid_i(hdr_rd_valid_i),
      .hdr_rd_law_i(hdr_rd_law_i),
      .txap_rd_valid_i(txap_rd_valid_i),
      .txap_rd_law_i(txap_rd_law_i),
      .knot_rd_valid_i(knot_rd_valid_i),
      .knot_rd_law_i(knot_rd_law_i),
      .knot_rd_idx_i(knot_rd_idx_i),
      .seq_state_i(seq_state_i),
      .seq_armed_i(seq_armed_i),
      .seq_pos_i(seq_pos_i),
      .ev_overrun_i(ev_overrun_i),
      .ev_shot_i(ev_shot_i),
      .ev_skip_bank_i(ev_skip_bank_i),
      .ev_skip_split_i(ev_skip_split_i),
      .ev_arm_refused_i(ev_arm_refused_i),
      .ev_wdog_i(ev_wdog_i),
      .ev_abort_end_i(ev_abort_end_i),
      .ev_strobe_err_i(ev_strobe_err_i),
      .ovr_ch_i(ovr_ch_i),
      .ev_clamp_i(ev_clamp_i),
      .ev_tx_cut_i(ev_tx_cut_i),
      .ev_trunc_i(ev_trunc_i),
      .ev_lost_i(ev_lost_i),
      .ev_gate_drop_i(ev_gate_drop_i),
      .ev_sweep_end_i(ev_sweep_end_i),
      .s_axil_awready_o(mutant_s_axil_awready),
      .s_axil_wready_o(mutant_s_axil_wready),
      .s_axil_bresp_o(mutant_s_axil_bresp),
      .s_axil_bvalid_o(mutant_s_axil_bvalid),
      .s_axil_arready_o(mutant_s_axil_arready),
      .s_axil_rdata_o(mutant_s_axil_rdata),
      .s_axil_rresp_o(mutant_s_axil_rresp),
      .s_axil_rvalid_o(mutant_s_axil_rvalid),
      .settings_o(mutant_settings),
      .sweep_o(mutant_sweep),
      .fir_a_o(mutant_fir_a),
      .fir_b_o(mutant_fir_b),
      .hilbert_o(mutant_hilbert),
      .tcg_o(mutant_tcg),
      .gain_trim_o(mutant_gain_trim),
      .trig_ext_en_o(mutant_trig_ext_en),
      .single_sweep_o(mutant_single_sweep),
      .trig_out_en_o(mutant_trig_out_en),
      .prf_period_o(mutant_prf_period),
      .wdog_cycles_o(mutant_wdog_cycles),
      .cmd_arm_o(mutant_cmd_arm),
      .cmd_disarm_o(mutant_cmd_disarm),
      .cmd_abort_o(mutant_cmd_abort),
      .cfg_hold_o(mutant_cfg_hold),
      .seq_rd_data_o(mutant_seq_rd_data),
      .hdr_rd_data_o(mutant_hdr_rd_data),
      .txap_rd_data_o(mutant_txap_rd_data),
      .knot_rd_data_o(mutant_knot_rd_data),
      .irq_o(mutant_irq)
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
  logic [28:0] same;

  assign same[0]  = original_s_axil_awready == mutant_s_axil_awready;
  assign same[1]  = original_s_axil_wready == mutant_s_axil_wready;
  assign same[2]  = original_s_axil_bresp == mutant_s_axil_bresp;
  assign same[3]  = original_s_axil_bvalid == mutant_s_axil_bvalid;
  assign same[4]  = original_s_axil_arready == mutant_s_axil_arready;
  assign same[5]  = original_s_axil_rdata == mutant_s_axil_rdata;
  assign same[6]  = original_s_axil_rresp == mutant_s_axil_rresp;
  assign same[7]  = original_s_axil_rvalid == mutant_s_axil_rvalid;
  assign same[8]  = original_settings == mutant_settings;
  assign same[9]  = original_sweep == mutant_sweep;
  assign same[10] = original_fir_a == mutant_fir_a;
  assign same[11] = original_fir_b == mutant_fir_b;
  assign same[12] = original_hilbert == mutant_hilbert;
  assign same[13] = original_tcg == mutant_tcg;
  assign same[14] = original_gain_trim == mutant_gain_trim;
  assign same[15] = original_trig_ext_en == mutant_trig_ext_en;
  assign same[16] = original_single_sweep == mutant_single_sweep;
  assign same[17] = original_trig_out_en == mutant_trig_out_en;
  assign same[18] = original_prf_period == mutant_prf_period;
  assign same[19] = original_wdog_cycles == mutant_wdog_cycles;
  assign same[20] = original_cmd_arm == mutant_cmd_arm;
  assign same[21] = original_cmd_disarm == mutant_cmd_disarm;
  assign same[22] = original_cmd_abort == mutant_cmd_abort;
  assign same[23] = original_cfg_hold == mutant_cfg_hold;
  assign same[24] = original_seq_rd_data == mutant_seq_rd_data;
  assign same[25] = original_hdr_rd_data == mutant_hdr_rd_data;
  assign same[26] = original_txap_rd_data == mutant_txap_rd_data;
  assign same[27] = original_knot_rd_data == mutant_knot_rd_data;
  assign same[28] = original_irq == mutant_irq;

  always_comb begin
    assert (&same);
  end

endmodule
