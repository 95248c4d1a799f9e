// Phased-array receive beamformer and echo processor, top level.
`include "npa_assert.svh"

module npa_top
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned DLY_DEPTH      = 1024,
    parameter int unsigned NLAW           = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC
    input logic                      adc_strobe_i,
    input logic [NCH-1:0][ADC_W-1:0] adc_data_i,
    input logic [NCH-1:0]            adc_ovr_i,

    // PULSERS AND TRIGGER
    output logic [NCH-1:0] fire_o,
    input  logic           trig_i,
    output logic           trig_o,

    // AXI4-LITE SLAVE
    input  logic [  AxiAw-1:0] s_axil_awaddr_i,
    input  logic               s_axil_awvalid_i,
    output logic               s_axil_awready_o,
    input  logic [  AxiDw-1:0] s_axil_wdata_i,
    input  logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input  logic               s_axil_wvalid_i,
    output logic               s_axil_wready_o,
    output logic [        1:0] s_axil_bresp_o,
    output logic               s_axil_bvalid_o,
    input  logic               s_axil_bready_i,
    input  logic [  AxiAw-1:0] s_axil_araddr_i,
    input  logic               s_axil_arvalid_i,
    output logic               s_axil_arready_o,
    output logic [  AxiDw-1:0] s_axil_rdata_o,
    output logic [        1:0] s_axil_rresp_o,
    output logic               s_axil_rvalid_o,
    input  logic               s_axil_rready_i,

    // RECORD STREAM
    output logic [AxisDw-1:0] m_rec_tdata_o,
    output logic [TuserW-1:0] m_rec_tuser_o,
    output logic              m_rec_tlast_o,
    output logic              m_rec_tvalid_o,
    input  logic              m_rec_tready_i,

    // GATE STREAM
    output logic [AxisDw-1:0] m_gate_tdata_o,
    output logic [TuserW-1:0] m_gate_tuser_o,
    output logic              m_gate_tlast_o,
    output logic              m_gate_tvalid_o,
    input  logic              m_gate_tready_i,

    output logic irq_o
);

  localparam int unsigned DlyAw = $clog2(DLY_DEPTH);
  localparam int unsigned NumHil = hil_coefs(CLK_PER_SAMPLE);

  // RESET
  logic rst_n;

  npa_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SETTINGS AND CONTROL
  settings_t                                               settings;
  sweep_cfg_t                                              sweep;
  logic        [    FirHalf-1:0][  CoefW-1:0]              fir_a;
  logic        [    FirHalf-1:0][  CoefW-1:0]              fir_b;
  logic        [     NumHil-1:0][  CoefW-1:0]              hilbert;
  tcg_point_t  [  TcgPoints-1:0]                           tcg;
  logic        [        NCH-1:0][       15:0]              gain_trim;
  logic                                                    trig_ext_en;
  logic                                                    single_sweep;
  logic                                                    trig_out_en;
  logic        [           31:0]                           prf_period;
  logic        [           31:0]                           wdog_cycles;
  logic                                                    cmd_arm;
  logic                                                    cmd_disarm;
  logic                                                    cmd_abort;
  logic                                                    cfg_hold;
  logic                                                    seq_boundary;
  logic                                                    pipe_idle;

  // LAW MEMORY AND SEQUENCE TABLE READS
  logic                                                    seq_rd_valid;
  logic        [       LawW-1:0]                           seq_rd_addr;
  seq_entry_t                                              seq_rd_data;
  logic                                                    hdr_rd_valid;
  logic        [       LawW-1:0]                           hdr_rd_law;
  logic        [    HeaderW-1:0]                           hdr_rd_data;
  logic                                                    txap_rd_valid;
  logic        [       LawW-1:0]                           txap_rd_law;
  logic        [        NCH-1:0][       31:0]              txap_rd_data;
  logic                                                    knot_rd_valid;
  logic        [       LawW-1:0]                           knot_rd_law;
  logic        [   KnotIdxW-1:0]                           knot_rd_idx;
  logic        [        NCH-1:0][       63:0]              knot_rd_data;

  // SHOT SETUP BROADCAST
  logic                                                    setup_start;
  logic        [   MaxNbeam-1:0][   LawW-1:0]              setup_rx_law;
  logic                                                    setup_hdr_valid;
  logic        [      BeamW-1:0]                           setup_hdr_beam;
  law_header_t                                             setup_hdr;
  logic                                                    setup_txap_valid;
  logic                                                    setup_txap_tx;
  logic        [      BeamW-1:0]                           setup_txap_beam;
  logic        [        NCH-1:0][       31:0]              setup_txap;
  logic                                                    desc_valid;
  rec_desc_t                                               desc;
  logic                                                    fire;
  logic        [      WallW-1:0]                           fire_wall;

  // DATAPATH
  logic        [      WallW-1:0]                           wall;
  logic                                                    ovr_strobe;
  logic        [        NCH-1:0]                           ovr_ch;
  logic                                                    slot_valid;
  slot_tag_t                                               slot_tag;
  logic                                                    rd_valid;
  logic        [        NCH-1:0][  DlyAw-1:0]              rd_addr;
  logic        [        NCH-1:0][        3:0]              rd_zero;
  logic                                                    win_valid;
  logic        [        NCH-1:0][        3:0][SampleW-1:0] win;
  logic                                                    dg_valid;
  slot_tag_t                                               dg_tag;
  logic        [        NCH-1:0][ PhaseW-1:0]              dg_phase;
  logic        [        NCH-1:0][WeightW-1:0]              dg_weight;
  logic                                                    beam_valid;
  slot_tag_t                                               beam_tag;
  logic        [BeamSampleW-1:0]                           beam_sample;
  logic        [      WsumW-1:0]                           beam_wsum;
  logic                                                    env_valid;
  slot_tag_t                                               env_tag;
  logic        [       EnvW-1:0]                           env_gained;
  logic        [       EnvW-1:0]                           env_ungained;
  logic                                                    env_trunc;
  logic                                                    post_idle;
  logic                                                    gate_idle;

  // STATUS AND EVENTS
  seq_state_e                                              seq_state;
  logic                                                    seq_armed;
  logic        [           15:0]                           seq_pos;
  logic                                                    ev_overrun;
  logic                                                    ev_shot;
  logic                                                    ev_skip_bank;
  logic                                                    ev_skip_split;
  logic                                                    ev_arm_refused;
  logic                                                    ev_wdog;
  logic                                                    ev_abort_end;
  logic                                                    ev_strobe_err;
  logic                                                    ev_clamp;
  logic                                                    ev_tx_cut;
  logic                                                    ev_trunc;
  logic                                                    ev_lost;
  logic                                                    ev_gate_drop;
  logic                                                    ev_sweep_end;

  assign pipe_idle = post_idle && gate_idle;

  // REGISTER FILE AND LAW MEMORY
  npa_regs #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM         (NBEAM),
      .ADC_W         (ADC_W),
      .DLY_DEPTH     (DLY_DEPTH),
      .NLAW          (NLAW)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .settings_o      (settings),
      .sweep_o         (sweep),
      .fir_a_o         (fir_a),
      .fir_b_o         (fir_b),
      .hilbert_o       (hilbert),
      .tcg_o           (tcg),
      .gain_trim_o     (gain_trim),
      .trig_ext_en_o   (trig_ext_en),
      .single_sweep_o  (single_sweep),
      .trig_out_en_o   (trig_out_en),
      .prf_period_o    (prf_period),
      .wdog_cycles_o   (wdog_cycles),
      .cmd_arm_o       (cmd_arm),
      .cmd_disarm_o    (cmd_disarm),
      .cmd_abort_o     (cmd_abort),
      .cfg_hold_o      (cfg_hold),
      .seq_boundary_i  (seq_boundary),
      .pipe_idle_i     (pipe_idle),
      .seq_rd_valid_i  (seq_rd_valid),
      .seq_rd_addr_i   (seq_rd_addr),
      .seq_rd_data_o   (seq_rd_data),
      .hdr_rd_valid_i  (hdr_rd_valid),
      .hdr_rd_law_i    (hdr_rd_law),
      .hdr_rd_data_o   (hdr_rd_data),
      .txap_rd_valid_i (txap_rd_valid),
      .txap_rd_law_i   (txap_rd_law),
      .txap_rd_data_o  (txap_rd_data),
      .knot_rd_valid_i (knot_rd_valid),
      .knot_rd_law_i   (knot_rd_law),
      .knot_rd_idx_i   (knot_rd_idx),
      .knot_rd_data_o  (knot_rd_data),
      .seq_state_i     (seq_state),
      .seq_armed_i     (seq_armed),
      .seq_pos_i       (seq_pos),
      .ev_overrun_i    (ev_overrun),
      .ev_shot_i       (ev_shot),
      .ev_skip_bank_i  (ev_skip_bank),
      .ev_skip_split_i (ev_skip_split),
      .ev_arm_refused_i(ev_arm_refused),
      .ev_wdog_i       (ev_wdog),
      .ev_abort_end_i  (ev_abort_end),
      .ev_strobe_err_i (ev_strobe_err),
      .ovr_ch_i        (ovr_ch),
      .ev_clamp_i      (ev_clamp),
      .ev_tx_cut_i     (ev_tx_cut),
      .ev_trunc_i      (ev_trunc),
      .ev_lost_i       (ev_lost),
      .ev_gate_drop_i  (ev_gate_drop),
      .ev_sweep_end_i  (ev_sweep_end),
      .irq_o           (irq_o)
  );

  // SHOT SEQUENCER
  npa_seq #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM         (NBEAM),
      .NLAW          (NLAW)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .settings_i        (settings),
      .sweep_i           (sweep),
      .trig_ext_en_i     (trig_ext_en),
      .single_sweep_i    (single_sweep),
      .trig_out_en_i     (trig_out_en),
      .prf_period_i      (prf_period),
      .wdog_cycles_i     (wdog_cycles),
      .cmd_arm_i         (cmd_arm),
      .cmd_disarm_i      (cmd_disarm),
      .cmd_abort_i       (cmd_abort),
      .cfg_hold_i        (cfg_hold),
      .boundary_o        (seq_boundary),
      .trig_i            (trig_i),
      .trig_o            (trig_o),
      .strobe_i          (adc_strobe_i),
      .wall_i            (wall),
      .ovr_strobe_i      (ovr_strobe),
      .seq_rd_valid_o    (seq_rd_valid),
      .seq_rd_addr_o     (seq_rd_addr),
      .seq_rd_data_i     (seq_rd_data),
      .hdr_rd_valid_o    (hdr_rd_valid),
      .hdr_rd_law_o      (hdr_rd_law),
      .hdr_rd_data_i     (hdr_rd_data),
      .txap_rd_valid_o   (txap_rd_valid),
      .txap_rd_law_o     (txap_rd_law),
      .txap_rd_data_i    (txap_rd_data),
      .setup_start_o     (setup_start),
      .setup_rx_law_o    (setup_rx_law),
      .setup_hdr_valid_o (setup_hdr_valid),
      .setup_hdr_beam_o  (setup_hdr_beam),
      .setup_hdr_o       (setup_hdr),
      .setup_txap_valid_o(setup_txap_valid),
      .setup_txap_tx_o   (setup_txap_tx),
      .setup_txap_beam_o (setup_txap_beam),
      .setup_txap_o      (setup_txap),
      .desc_valid_o      (desc_valid),
      .desc_o            (desc),
      .fire_o            (fire),
      .fire_wall_o       (fire_wall),
      .slot_valid_o      (slot_valid),
      .slot_tag_o        (slot_tag),
      .state_o           (seq_state),
      .armed_o           (seq_armed),
      .pos_o             (seq_pos),
      .ev_overrun_o      (ev_overrun),
      .ev_shot_o         (ev_shot),
      .ev_skip_bank_o    (ev_skip_bank),
      .ev_skip_split_o   (ev_skip_split),
      .ev_arm_refused_o  (ev_arm_refused),
      .ev_wdog_o         (ev_wdog),
      .ev_abort_end_o    (ev_abort_end)
  );

  // TRANSMIT
  npa_tx #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM         (NBEAM)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .setup_txap_valid_i(setup_txap_valid),
      .setup_txap_tx_i   (setup_txap_tx),
      .setup_txap_i      (setup_txap),
      .pulse_width_i     (settings.pulse_width),
      .fire_i            (fire),
      .fire_o            (fire_o),
      .ev_tx_cut_o       (ev_tx_cut)
  );

  // CHANNELS AND DELAY RAM
  npa_chan #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .DLY_DEPTH     (DLY_DEPTH)
  ) u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .adc_strobe_i   (adc_strobe_i),
      .adc_data_i     (adc_data_i),
      .adc_ovr_i      (adc_ovr_i),
      .dc_shift_i     (settings.dc_shift),
      .gain_trim_i    (gain_trim),
      .wall_o         (wall),
      .ovr_strobe_o   (ovr_strobe),
      .ovr_ch_o       (ovr_ch),
      .ev_strobe_err_o(ev_strobe_err),
      .rd_valid_i     (rd_valid),
      .rd_addr_i      (rd_addr),
      .rd_zero_i      (rd_zero),
      .win_valid_o    (win_valid),
      .win_o          (win)
  );

  // DELAY GENERATOR
  npa_dgen #(
      .NCH      (NCH),
      .NBEAM    (NBEAM),
      .DLY_DEPTH(DLY_DEPTH),
      .NLAW     (NLAW)
  ) u_dgen (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .start_delay_i     (settings.start_delay),
      .setup_start_i     (setup_start),
      .setup_rx_law_i    (setup_rx_law),
      .setup_hdr_valid_i (setup_hdr_valid),
      .setup_hdr_beam_i  (setup_hdr_beam),
      .setup_hdr_i       (setup_hdr),
      .setup_txap_valid_i(setup_txap_valid),
      .setup_txap_tx_i   (setup_txap_tx),
      .setup_txap_beam_i (setup_txap_beam),
      .setup_txap_i      (setup_txap),
      .fire_i            (fire),
      .fire_wall_i       (fire_wall),
      .knot_rd_valid_o   (knot_rd_valid),
      .knot_rd_law_o     (knot_rd_law),
      .knot_rd_idx_o     (knot_rd_idx),
      .knot_rd_data_i    (knot_rd_data),
      .slot_valid_i      (slot_valid),
      .slot_tag_i        (slot_tag),
      .rd_valid_o        (rd_valid),
      .rd_addr_o         (rd_addr),
      .rd_zero_o         (rd_zero),
      .dg_valid_o        (dg_valid),
      .dg_tag_o          (dg_tag),
      .dg_phase_o        (dg_phase),
      .dg_weight_o       (dg_weight),
      .ev_clamp_o        (ev_clamp)
  );

  // FRACTIONAL DELAY AND SUM
  npa_sum #(
      .NCH(NCH)
  ) u_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .norm_shift_i(settings.norm_shift),
      .dg_valid_i  (dg_valid),
      .dg_tag_i    (dg_tag),
      .dg_phase_i  (dg_phase),
      .dg_weight_i (dg_weight),
      .win_valid_i (win_valid),
      .win_i       (win),
      .beam_valid_o(beam_valid),
      .beam_tag_o  (beam_tag),
      .beam_o      (beam_sample),
      .beam_wsum_o (beam_wsum)
  );

  // ECHO PROCESSING
  npa_post #(
      .NBEAM         (NBEAM),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_post (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .settings_i    (settings),
      .fir_a_i       (fir_a),
      .fir_b_i       (fir_b),
      .hilbert_i     (hilbert),
      .tcg_i         (tcg),
      .desc_valid_i  (desc_valid),
      .desc_i        (desc),
      .beam_valid_i  (beam_valid),
      .beam_tag_i    (beam_tag),
      .beam_i        (beam_sample),
      .beam_wsum_i   (beam_wsum),
      .env_valid_o   (env_valid),
      .env_tag_o     (env_tag),
      .env_gained_o  (env_gained),
      .env_ungained_o(env_ungained),
      .env_trunc_o   (env_trunc),
      .m_rec_tdata_o (m_rec_tdata_o),
      .m_rec_tuser_o (m_rec_tuser_o),
      .m_rec_tlast_o (m_rec_tlast_o),
      .m_rec_tvalid_o(m_rec_tvalid_o),
      .m_rec_tready_i(m_rec_tready_i),
      .idle_o        (post_idle),
      .ev_trunc_o    (ev_trunc),
      .ev_lost_o     (ev_lost)
  );

  // GATES
  npa_gate #(
      .NBEAM(NBEAM)
  ) u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rec_len_i      (settings.rec_len),
      .fit_span_log2_i(settings.fit_span_log2),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .env_valid_i    (env_valid),
      .env_tag_i      (env_tag),
      .env_gained_i   (env_gained),
      .env_ungained_i (env_ungained),
      .env_trunc_i    (env_trunc),
      .m_gate_tdata_o (m_gate_tdata_o),
      .m_gate_tuser_o (m_gate_tuser_o),
      .m_gate_tlast_o (m_gate_tlast_o),
      .m_gate_tvalid_o(m_gate_tvalid_o),
      .m_gate_tready_i(m_gate_tready_i),
      .idle_o         (gate_idle),
      .ev_gate_drop_o (ev_gate_drop),
      .ev_sweep_end_o (ev_sweep_end)
  );

  // PARAMETER CHECKS
  `NPA_ASSERT_INIT(nch_range_a, NCH >= 16 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(cps_range_a, CLK_PER_SAMPLE >= 2 && CLK_PER_SAMPLE <= 8)
  `NPA_ASSERT_INIT(nbeam_range_a, NBEAM >= 1 && NBEAM <= CLK_PER_SAMPLE)
  `NPA_ASSERT_INIT(adc_w_range_a, ADC_W >= 10 && ADC_W <= 16)
  `NPA_ASSERT_INIT(dly_depth_range_a,
                   DLY_DEPTH >= 256 && DLY_DEPTH <= 4096 && (DLY_DEPTH & (DLY_DEPTH - 1)) == 0)
  `NPA_ASSERT_INIT(nlaw_range_a, NLAW >= 32 && NLAW <= 256 && (NLAW & (NLAW - 1)) == 0)

  // STREAM PROTOCOL
  `NPA_ASSERT(rec_hold_a, m_rec_tvalid_o && !m_rec_tready_i |=> m_rec_tvalid_o && $stable
                          (m_rec_tdata_o) && $stable(m_rec_tuser_o) && $stable(m_rec_tlast_o),
              clk_i, rst_n)
  `NPA_ASSERT(gate_hold_a, m_gate_tvalid_o && !m_gate_tready_i |=> m_gate_tvalid_o && $stable
                           (m_gate_tdata_o) && $stable(m_gate_tuser_o) && $stable(m_gate_tlast_o),
              clk_i, rst_n)
  `NPA_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_n)
  `NPA_ASSERT_KNOWN(fire_known_a, fire_o, clk_i, rst_n)

endmodule
