// Miter of npa_tfm_seq against the mutant named by NPA_MUTANT, with every output compared.
module npa_tfm_seq_miter
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 16,
    parameter int unsigned CLK_PER_SAMPLE = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic adc_strobe_i,
    input logic trig_i,
    input cfg_t cfg_i,
    input logic trig_ext_i,
    input logic continuous_i,
    input logic trig_out_en_i,
    input logic [31:0] wdog_i,
    input logic arm_i,
    input logic disarm_i,
    input logic abort_i,
    input logic commit_pending_i,
    input logic cap_done_i,
    input logic accum_done_i,
    input logic out_done_i
);

  // BOTH COPIES
  logic original_commit_ok;
  logic [NCH-1:0] original_fire;
  logic original_trig;
  logic original_cap_start;
  logic original_cap_first;
  logic original_cap_abort;
  shot_t original_shot;
  logic original_proc_start;
  logic original_proc_abort;
  logic original_frame_abort;
  logic original_ev_strobe_err;
  logic original_ev_wdog;
  logic original_ev_arm_refused;
  logic original_ev_overrun;
  logic original_ev_shot;
  logic original_ev_abort_end;
  logic original_armed;
  phase_e original_phase;
  logic original_in_frame;
  logic [CountW-1:0] original_tx_index;
  logic mutant_commit_ok;
  logic [NCH-1:0] mutant_fire;
  logic mutant_trig;
  logic mutant_cap_start;
  logic mutant_cap_first;
  logic mutant_cap_abort;
  shot_t mutant_shot;
  logic mutant_proc_start;
  logic mutant_proc_abort;
  logic mutant_frame_abort;
  logic mutant_ev_strobe_err;
  logic mutant_ev_wdog;
  logic mutant_ev_arm_refused;
  logic mutant_ev_overrun;
  logic mutant_ev_shot;
  logic mutant_ev_abort_end;
  logic mutant_armed;
  phase_e mutant_phase;
  logic mutant_in_frame;
  logic [CountW-1:0] mutant_tx_index;

  npa_tfm_seq #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_original (
      .*,
      .commit_ok_o     (original_commit_ok),
      .fire_o          (original_fire),
      .trig_o          (original_trig),
      .cap_start_o     (original_cap_start),
      .cap_first_o     (original_cap_first),
      .cap_abort_o     (original_cap_abort),
      .shot_o          (original_shot),
      .proc_start_o    (original_proc_start),
      .proc_abort_o    (original_proc_abort),
      .frame_abort_o   (original_frame_abort),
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

  `NPA_MUTANT #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_mutant (
      .*,
      .commit_ok_o     (mutant_commit_ok),
      .fire_o          (mutant_fire),
      .trig_o          (mutant_trig),
      .cap_start_o     (mutant_cap_start),
      .cap_first_o     (mutant_cap_first),
      .cap_abort_o     (mutant_cap_abort),
      .shot_o          (mutant_shot),
      .proc_start_o    (mutant_proc_start),
      .proc_abort_o    (mutant_proc_abort),
      .frame_abort_o   (mutant_frame_abort),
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

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  logic [19:0] same;

  assign same[0] = original_commit_ok == mutant_commit_ok;
  assign same[1] = original_fire == mutant_fire;
  assign same[2] = original_trig == mutant_trig;
  assign same[3] = original_cap_start == mutant_cap_start;
  assign same[4] = original_cap_first == mutant_cap_first;
  assign same[5] = original_cap_abort == mutant_cap_abort;
  assign same[6] = original_shot == mutant_shot;
  assign same[7] = original_proc_start == mutant_proc_start;
  assign same[8] = original_proc_abort == mutant_proc_abort;
  assign same[9] = original_frame_abort == mutant_frame_abort;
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

  always_comb begin
    assert (&same);
  end

endmodule
