// Full-matrix-capture total-focusing imaging engine, top level.
`include "npa_assert.svh"

module npa_tfm_top
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned ASCAN_DEPTH    = 2048,
    parameter int unsigned NPIX_MAX       = 65536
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

    // IMAGE STREAM
    output logic [AxisDw-1:0] m_img_tdata_o,
    output logic [TuserW-1:0] m_img_tuser_o,
    output logic              m_img_tlast_o,
    output logic              m_img_tvalid_o,
    input  logic              m_img_tready_i,

    output logic irq_o
);

  localparam int unsigned IndexW = $clog2(ASCAN_DEPTH);
  localparam int unsigned TreeW = tree_width(NCH);
  localparam int unsigned AccW = acc_width(NCH);

  // RESET
  logic rst_n;

  npa_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SETTINGS AND CONTROL
  cfg_t                                    cfg;
  logic       [     NCH-1:0][ WeightW-1:0] rx_weight;
  logic       [     NCH-1:0][ WeightW-1:0] tx_weight;
  logic       [     NCH-1:0][   GainW-1:0] gain;
  logic       [HilCoefs-1:0][HilCoefW-1:0] hilbert;
  logic                                    trig_ext;
  logic                                    continuous;
  logic                                    trig_out_en;
  logic       [        31:0]               wdog;
  logic                                    arm;
  logic                                    disarm;
  logic                                    abort;
  logic                                    commit_ok;
  logic                                    commit_pending;

  // EVENTS AND STATUS
  logic                                    ev_strobe_err;
  logic                                    ev_wdog;
  logic                                    ev_arm_refused;
  logic                                    ev_overrun;
  logic                                    ev_shot;
  logic                                    ev_frame_end;
  logic                                    ev_drop;
  logic                                    ev_abort_end;
  logic                                    armed;
  phase_e                                  phase;
  logic                                    in_frame;
  logic                                    out_empty;
  logic       [  CountW-1:0]               tx_index;

  // SHOT CONTROL
  logic                                    cap_start;
  logic                                    cap_first;
  logic                                    cap_abort;
  logic                                    cap_done;
  logic                                    frame_ovr;
  shot_t                                   shot;
  logic                                    proc_start;
  logic                                    proc_abort;
  logic                                    frame_abort;
  logic                                    accum_done;
  logic                                    out_done;

  // PIXEL PATH
  logic                                    rd_valid;
  logic       [     NCH-1:0][  IndexW-1:0] rd_index;
  logic       [     NCH-1:0][         1:0] rd_zero;
  logic       [     NCH-1:0][   2*IqW-1:0] win;
  logic                                    issue_ok;
  logic                                    issue_beat;
  logic                                    sum_valid;
  logic       [     NCH-1:0][  PhaseW-1:0] lane_phase;
  logic       [     NCH-1:0]               lane_active;
  pixel_tag_t                              sum_tag;
  logic                                    term_valid;
  logic       [   TreeW-1:0]               term_i;
  logic       [   TreeW-1:0]               term_q;
  pixel_tag_t                              term_tag;
  logic                                    image_valid;
  logic       [    AccW-1:0]               image_i;
  logic       [    AccW-1:0]               image_q;
  pixel_tag_t                              image_tag;
  tuser_t                                  img_tuser;

  // REGISTERS
  npa_tfm_regs #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH),
      .NPIX_MAX      (NPIX_MAX)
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
      .adc_strobe_i    (adc_strobe_i),
      .adc_ovr_i       (adc_ovr_i),
      .cfg_o           (cfg),
      .rx_weight_o     (rx_weight),
      .tx_weight_o     (tx_weight),
      .gain_o          (gain),
      .hilbert_o       (hilbert),
      .trig_ext_o      (trig_ext),
      .continuous_o    (continuous),
      .trig_out_en_o   (trig_out_en),
      .wdog_o          (wdog),
      .arm_o           (arm),
      .disarm_o        (disarm),
      .abort_o         (abort),
      .commit_ok_i     (commit_ok),
      .commit_pending_o(commit_pending),
      .ev_strobe_err_i (ev_strobe_err),
      .ev_wdog_i       (ev_wdog),
      .ev_arm_refused_i(ev_arm_refused),
      .ev_overrun_i    (ev_overrun),
      .ev_shot_i       (ev_shot),
      .ev_frame_end_i  (ev_frame_end),
      .ev_drop_i       (ev_drop),
      .ev_abort_end_i  (ev_abort_end),
      .armed_i         (armed),
      .phase_i         (phase),
      .in_frame_i      (in_frame),
      .out_empty_i     (out_empty),
      .tx_index_i      (tx_index),
      .irq_o           (irq_o)
  );

  // SEQUENCER
  npa_tfm_seq #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .adc_strobe_i    (adc_strobe_i),
      .trig_i          (trig_i),
      .cfg_i           (cfg),
      .trig_ext_i      (trig_ext),
      .continuous_i    (continuous),
      .trig_out_en_i   (trig_out_en),
      .wdog_i          (wdog),
      .arm_i           (arm),
      .disarm_i        (disarm),
      .abort_i         (abort),
      .commit_pending_i(commit_pending),
      .commit_ok_o     (commit_ok),
      .fire_o          (fire_o),
      .trig_o          (trig_o),
      .cap_start_o     (cap_start),
      .cap_first_o     (cap_first),
      .cap_abort_o     (cap_abort),
      .cap_done_i      (cap_done),
      .shot_o          (shot),
      .proc_start_o    (proc_start),
      .proc_abort_o    (proc_abort),
      .frame_abort_o   (frame_abort),
      .accum_done_i    (accum_done),
      .out_done_i      (out_done),
      .ev_strobe_err_o (ev_strobe_err),
      .ev_wdog_o       (ev_wdog),
      .ev_arm_refused_o(ev_arm_refused),
      .ev_overrun_o    (ev_overrun),
      .ev_shot_o       (ev_shot),
      .ev_abort_end_o  (ev_abort_end),
      .armed_o         (armed),
      .phase_o         (phase),
      .in_frame_o      (in_frame),
      .tx_index_o      (tx_index)
  );

  // CAPTURE
  npa_tfm_capture #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH)
  ) u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .adc_strobe_i(adc_strobe_i),
      .adc_data_i  (adc_data_i),
      .adc_ovr_i   (adc_ovr_i),
      .dc_shift_i  (cfg.dc_shift),
      .gain_i      (gain),
      .hilbert_i   (hilbert),
      .start_i     (cfg.start),
      .length_i    (cfg.length),
      .cap_start_i (cap_start),
      .cap_first_i (cap_first),
      .cap_abort_i (cap_abort),
      .cap_done_o  (cap_done),
      .frame_ovr_o (frame_ovr),
      .rd_valid_i  (rd_valid),
      .rd_index_i  (rd_index),
      .rd_zero_i   (rd_zero),
      .win_o       (win)
  );

  // DELAYS
  npa_tfm_dgen #(
      .NCH        (NCH),
      .ASCAN_DEPTH(ASCAN_DEPTH)
  ) u_dgen (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .cap_start_i (cap_start),
      .proc_start_i(proc_start),
      .proc_abort_i(proc_abort),
      .shot_i      (shot),
      .issue_ok_i  (issue_ok),
      .issue_beat_o(issue_beat),
      .rd_valid_o  (rd_valid),
      .rd_index_o  (rd_index),
      .rd_zero_o   (rd_zero),
      .sum_valid_o (sum_valid),
      .phase_o     (lane_phase),
      .active_o    (lane_active),
      .tag_o       (sum_tag)
  );

  // PIXEL SUM
  npa_tfm_sum #(
      .NCH(NCH)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (sum_valid),
      .phase_i    (lane_phase),
      .active_i   (lane_active),
      .tag_i      (sum_tag),
      .win_i      (win),
      .rx_weight_i(rx_weight),
      .tx_weight_i(tx_weight),
      .shot_i     (shot),
      .out_valid_o(term_valid),
      .out_i_o    (term_i),
      .out_q_o    (term_q),
      .tag_o      (term_tag)
  );

  // IMAGE MEMORY
  npa_tfm_accum #(
      .NCH     (NCH),
      .NPIX_MAX(NPIX_MAX)
  ) u_accum (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .proc_start_i(proc_start),
      .proc_abort_i(proc_abort),
      .in_valid_i  (term_valid),
      .in_i_i      (term_i),
      .in_q_i      (term_q),
      .tag_i       (term_tag),
      .out_valid_o (image_valid),
      .out_i_o     (image_i),
      .out_q_o     (image_q),
      .tag_o       (image_tag),
      .done_o      (accum_done)
  );

  // OUTPUT
  npa_tfm_out #(
      .NCH(NCH)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .out_shift_i   (cfg.out_shift),
      .frame_ovr_i   (frame_ovr),
      .proc_abort_i  (proc_abort),
      .frame_abort_i (frame_abort),
      .in_valid_i    (image_valid),
      .in_i_i        (image_i),
      .in_q_i        (image_q),
      .tag_i         (image_tag),
      .issue_beat_i  (issue_beat),
      .issue_ok_o    (issue_ok),
      .m_img_tdata_o (m_img_tdata_o),
      .m_img_tuser_o (img_tuser),
      .m_img_tlast_o (m_img_tlast_o),
      .m_img_tvalid_o(m_img_tvalid_o),
      .m_img_tready_i(m_img_tready_i),
      .done_o        (out_done),
      .ev_frame_end_o(ev_frame_end),
      .ev_drop_o     (ev_drop),
      .empty_o       (out_empty)
  );

  assign m_img_tuser_o = img_tuser;

  // ASSERTIONS
  // Nothing is offered or taken while the internal reset is asserted.
  `NPA_ASSERT(
      quiet_in_reset_a,
      !rst_n |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o && !s_axil_bvalid_o && !s_axil_rvalid_o && !m_img_tvalid_o && fire_o == '0 && !trig_o && !irq_o,
      clk_i, 1'b1)
  `NPA_ASSERT(img_hold_a, m_img_tvalid_o && !m_img_tready_i |=> m_img_tvalid_o && $stable
                          (m_img_tdata_o) && $stable(m_img_tuser_o) && $stable(m_img_tlast_o))
  `NPA_ASSERT(img_tlast_quiet_a, !m_img_tvalid_o |-> !m_img_tlast_o)
  `NPA_ASSERT_KNOWN(outputs_known_a, {fire_o, trig_o, irq_o, m_img_tvalid_o, s_axil_bvalid_o,
                                      s_axil_rvalid_o})
  `NPA_COVER(stall_while_processing_c, m_img_tvalid_o && !m_img_tready_i && phase == PhaseProcess)

endmodule
