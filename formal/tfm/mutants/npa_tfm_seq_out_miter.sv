// Miter of the sequencer and output unit together, against the pair with a mutated unit.
`ifndef NPA_SEQ_MUTANT
`define NPA_SEQ_MUTANT npa_tfm_seq
`endif
`ifndef NPA_OUT_MUTANT
`define NPA_OUT_MUTANT npa_tfm_out
`endif

module npa_tfm_seq_out_miter
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 16,
    parameter int unsigned CLK_PER_SAMPLE = 2,

    localparam int unsigned AccW = acc_width(NCH)
) (
    input logic clk_i,
    input logic rst_ni,

    // ENGINE PORTS
    input logic adc_strobe_i,
    input logic trig_i,
    input logic m_img_tready_i,

    // REGISTERS
    input cfg_t        cfg_i,             // out_shift also goes to the output unit, as in the top
    input logic        trig_ext_i,
    input logic        continuous_i,
    input logic        trig_out_en_i,
    input logic [31:0] wdog_i,
    input logic        arm_i,
    input logic        disarm_i,
    input logic        abort_i,
    input logic        commit_pending_i,

    // CAPTURE, DELAYS AND IMAGE MEMORY
    input logic             cap_done_i,
    input logic             frame_ovr_i,
    input logic             issue_beat_i,
    input logic             accum_done_i,
    input logic             in_valid_i,
    input logic [AccW-1:0]  in_i_i,
    input logic [AccW-1:0]  in_q_i,
    input pixel_tag_t       tag_i
);

  // ORIGINAL PAIR
  logic              original_commit_ok;
  logic [NCH-1:0]    original_fire;
  logic              original_trig;
  logic              original_cap_start;
  logic              original_cap_first;
  logic              original_cap_abort;
  shot_t             original_shot;
  logic              original_proc_start;
  logic              original_proc_abort;
  logic              original_frame_abort;
  logic              original_ev_strobe_err;
  logic              original_ev_wdog;
  logic              original_ev_arm_refused;
  logic              original_ev_overrun;
  logic              original_ev_shot;
  logic              original_ev_abort_end;
  logic              original_armed;
  phase_e            original_phase;
  logic              original_in_frame;
  logic [CountW-1:0] original_tx_index;
  logic              original_out_done;
  logic              original_issue_ok;
  logic [AxisDw-1:0] original_tdata;
  tuser_t            original_tuser;
  logic              original_tlast;
  logic              original_tvalid;
  logic              original_frame_end;
  logic              original_drop;
  logic              original_empty;

  npa_tfm_seq #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_original_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_strobe_i    (adc_strobe_i),
      .trig_i          (trig_i),
      .cfg_i           (cfg_i),
      .trig_ext_i      (trig_ext_i),
      .continuous_i    (continuous_i),
      .trig_out_en_i   (trig_out_en_i),
      .wdog_i          (wdog_i),
      .arm_i           (arm_i),
      .disarm_i        (disarm_i),
      .abort_i         (abort_i),
      .commit_pending_i(commit_pending_i),
      .commit_ok_o     (original_commit_ok),
      .fire_o          (original_fire),
      .trig_o          (original_trig),
      .cap_start_o     (original_cap_start),
      .cap_first_o     (original_cap_first),
      .cap_abort_o     (original_cap_abort),
      .cap_done_i      (cap_done_i),
      .shot_o          (original_shot),
      .proc_start_o    (original_proc_start),
      .proc_abort_o    (original_proc_abort),
      .frame_abort_o   (original_frame_abort),
      .accum_done_i    (accum_done_i),
      .out_done_i      (original_out_done),
      .ev_strobe_err_o (original_ev_strobe_err),
      .ev_wdog_o       (original_ev_wdog),
      .ev_arm_refused_o(original_ev_arm_refused),
      .ev_overrun_o    (original_ev_overrun),
      .ev_shot_o       (original_ev_shot),
      .ev_abort_end_o  (original_ev_abort_end),
      .armed_o         (original_armed),
      .phase_o         (original_phase),
      .in_frame_o      (original_in_frame),
      .tx_index_o      (original_tx_index)
  );

  npa_tfm_out #(
      .NCH(NCH)
  ) u_original_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .out_shift_i   (cfg_i.out_shift),
      .frame_ovr_i   (frame_ovr_i),
      .proc_abort_i  (original_proc_abort),
      .frame_abort_i (original_frame_abort),
      .in_valid_i    (in_valid_i),
      .in_i_i        (in_i_i),
      .in_q_i        (in_q_i),
      .tag_i         (tag_i),
      .issue_beat_i  (issue_beat_i),
      .issue_ok_o    (original_issue_ok),
      .m_img_tdata_o (original_tdata),
      .m_img_tuser_o (original_tuser),
      .m_img_tlast_o (original_tlast),
      .m_img_tvalid_o(original_tvalid),
      .m_img_tready_i(m_img_tready_i),
      .done_o        (original_out_done),
      .ev_frame_end_o(original_frame_end),
      .ev_drop_o     (original_drop),
      .empty_o       (original_empty)
  );

  // MUTANT PAIR
  logic              mutant_commit_ok;
  logic [NCH-1:0]    mutant_fire;
  logic              mutant_trig;
  logic              mutant_cap_start;
  logic              mutant_cap_first;
  logic              mutant_cap_abort;
  shot_t             mutant_shot;
  logic              mutant_proc_start;
  logic              mutant_proc_abort;
  logic              mutant_frame_abort;
  logic              mutant_ev_strobe_err;
  logic              mutant_ev_wdog;
  logic              mutant_ev_arm_refused;
  logic              mutant_ev_overrun;
  logic              mutant_ev_shot;
  logic              mutant_ev_abort_end;
  logic              mutant_armed;
  phase_e            mutant_phase;
  logic              mutant_in_frame;
  logic [CountW-1:0] mutant_tx_index;
  logic              mutant_out_done;
  logic              mutant_issue_ok;
  logic [AxisDw-1:0] mutant_tdata;
  tuser_t            mutant_tuser;
  logic              mutant_tlast;
  logic              mutant_tvalid;
  logic              mutant_frame_end;
  logic              mutant_drop;
  logic              mutant_empty;

  `NPA_SEQ_MUTANT #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_mutant_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_strobe_i    (adc_strobe_i),
      .trig_i          (trig_i),
      .cfg_i           (cfg_i),
      .trig_ext_i      (trig_ext_i),
      .continuous_i    (continuous_i),
      .trig_out_en_i   (trig_out_en_i),
      .wdog_i          (wdog_i),
      .arm_i           (arm_i),
      .disarm_i        (disarm_i),
      .abort_i         (abort_i),
      .commit_pending_i(commit_pending_i),
      .commit_ok_o     (mutant_commit_ok),
      .fire_o          (mutant_fire),
      .trig_o          (mutant_trig),
      .cap_start_o     (mutant_cap_start),
      .cap_first_o     (mutant_cap_first),
      .cap_abort_o     (mutant_cap_abort),
      .cap_done_i      (cap_done_i),
      .shot_o          (mutant_shot),
      .proc_start_o    (mutant_proc_start),
      .proc_abort_o    (mutant_proc_abort),
      .frame_abort_o   (mutant_frame_abort),
      .accum_done_i    (accum_done_i),
      .out_done_i      (mutant_out_done),
      .ev_strobe_err_o (mutant_ev_strobe_err),
      .ev_wdog_o       (mutant_ev_wdog),
      .ev_arm_refused_o(mutant_ev_arm_refused),
      .ev_overrun_o    (mutant_ev_overrun),
      .ev_shot_o       (mutant_ev_shot),
      .ev_abort_end_o  (mutant_ev_abort_end),
      .armed_o         (mutant_armed),
      .phase_o         (mutant_phase),
      .in_frame_o      (mutant_in_frame),
      .tx_index_o      (mutant_tx_index)
  );

  `NPA_OUT_MUTANT #(
      .NCH(NCH)
  ) u_mutant_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .out_shift_i   (cfg_i.out_shift),
      .frame_ovr_i   (frame_ovr_i),
      .proc_abort_i  (mutant_proc_abort),
      .frame_abort_i (mutant_frame_abort),
      .in_valid_i    (in_valid_i),
      .in_i_i        (in_i_i),
      .in_q_i        (in_q_i),
      .tag_i         (tag_i),
      .issue_beat_i  (issue_beat_i),
      .issue_ok_o    (mutant_issue_ok),
      .m_img_tdata_o (mutant_tdata),
      .m_img_tuser_o (mutant_tuser),
      .m_img_tlast_o (mutant_tlast),
      .m_img_tvalid_o(mutant_tvalid),
      .m_img_tready_i(m_img_tready_i),
      .done_o        (mutant_out_done),
      .ev_frame_end_o(mutant_frame_end),
      .ev_drop_o     (mutant_drop),
      .empty_o       (mutant_empty)
  );

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  // The done pulse of the output unit stays inside the pair and is not compared.
  logic [27:0] same;

  assign same[0]  = original_commit_ok == mutant_commit_ok;
  assign same[1]  = original_fire == mutant_fire;
  assign same[2]  = original_trig == mutant_trig;
  assign same[3]  = original_cap_start == mutant_cap_start;
  assign same[4]  = original_cap_first == mutant_cap_first;
  assign same[5]  = original_cap_abort == mutant_cap_abort;
  assign same[6]  = original_shot == mutant_shot;
  assign same[7]  = original_proc_start == mutant_proc_start;
  assign same[8]  = original_proc_abort == mutant_proc_abort;
  assign same[9]  = original_frame_abort == mutant_frame_abort;
  assign same[10] = original_ev_strobe_err == mutant_ev_strobe_err;
  assign same[11] = original_ev_wdog == mutant_ev_wdog;
  assign same[12] = original_ev_arm_refused == mutant_ev_arm_refused;
  assign same[13] = original_ev_overrun == mutant_ev_overrun;
  assign same[14] = original_ev_shot == mutant_ev_shot;
  assign same[15] = original_ev_abort_end == mutant_ev_abort_end;
  assign same[16] = original_armed == mutant_armed;
  assign same[17] = original_phase == mutant_phase;
  assign same[18] = original_in_frame == mutant_in_frame;
  assign same[19] = original_tx_index == mutant_tx_index;
  assign same[20] = original_issue_ok == mutant_issue_ok;
  assign same[21] = original_tdata == mutant_tdata;
  assign same[22] = original_tuser == mutant_tuser;
  assign same[23] = original_tlast == mutant_tlast;
  assign same[24] = original_tvalid == mutant_tvalid;
  assign same[25] = original_frame_end == mutant_frame_end;
  assign same[26] = original_drop == mutant_drop;
  assign same[27] = original_empty == mutant_empty;

  // FIFO RAM REQUESTS
  // The RAM is cut in the proof script, so its requests are compared here.
  logic same_ram;
  assign same_ram =
      u_original_out.u_fifo.g_ram.ram_write == u_mutant_out.u_fifo.g_ram.ram_write &&
      u_original_out.u_fifo.g_ram.ram_read == u_mutant_out.u_fifo.g_ram.ram_read &&
      (!u_original_out.u_fifo.g_ram.ram_write ||
       (u_original_out.u_fifo.g_ram.wptr_q == u_mutant_out.u_fifo.g_ram.wptr_q &&
        u_original_out.u_fifo.in_data_i == u_mutant_out.u_fifo.in_data_i)) &&
      (!u_original_out.u_fifo.g_ram.ram_read ||
       u_original_out.u_fifo.g_ram.rptr_q == u_mutant_out.u_fifo.g_ram.rptr_q);

  always_comb begin
    assert (&same && same_ram);
  end

endmodule
