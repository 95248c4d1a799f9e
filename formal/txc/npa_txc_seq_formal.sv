// Formal harness of the transmit sequencer with free triggers, strobes, commands, settings and fetch results.
module npa_txc_seq_formal
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH  = 8,
    parameter int unsigned NLAW = 4,

    localparam int unsigned LawW   = $clog2(NLAW),
    localparam int unsigned EntryW = $clog2(2 * NLAW),
    localparam int unsigned TabW   = LawW + TxcWaveIdxW
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       strobe_i,
    input logic                       trig_i,
    input txc_cfg_t                   cfg_i,
    input logic      [          31:0] prf_next_i,
    input logic      [TxcSeqLenW-1:0] seq_len_i,
    input logic                       trig_ext_i,
    input logic                       continuous_i,
    input logic                       arm_i,
    input logic                       disarm_i,
    input logic                       abort_i,
    input logic      [      TabW-1:0] tab_rdata_i,
    input logic                       fetch_busy_i,
    input logic                       fetch_done_i,
    input logic                       fetch_skip_i,
    input logic                       load_valid_i,
    input txc_load_t [           3:0] load_i,
    input logic                       clip_i
);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // SEQUENCER
  // The outputs are read by the bound checker only.
  /* verilator lint_off PINCONNECTEMPTY */
  npa_txc_seq #(
      .NCH           (NCH),
      .NLAW          (NLAW),
      .CLK_PER_SAMPLE(2)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .strobe_i        (strobe_i),
      .trig_i          (trig_i),
      .cfg_i           (cfg_i),
      .prf_next_i      (prf_next_i),
      .seq_len_i       (seq_len_i),
      .trig_ext_i      (trig_ext_i),
      .continuous_i    (continuous_i),
      .arm_i           (arm_i),
      .disarm_i        (disarm_i),
      .abort_i         (abort_i),
      .boundary_o      (),
      .tab_re_o        (),
      .tab_addr_o      (),
      .tab_rdata_i     (tab_rdata_i),
      .fetch_start_o   (),
      .fetch_law_o     (),
      .fetch_select_o  (),
      .fetch_busy_i    (fetch_busy_i),
      .fetch_done_i    (fetch_done_i),
      .fetch_skip_i    (fetch_skip_i),
      .load_valid_i    (load_valid_i),
      .load_i          (load_i),
      .fire_o          (),
      .chan_abort_o    (),
      .en_lead_o       (),
      .en_tail_o       (),
      .clip_i          (clip_i),
      .blank_o         (),
      .trig_o          (),
      .ev_strobe_err_o (),
      .ev_wdog_o       (),
      .ev_bank_o       (),
      .ev_clip_o       (),
      .ev_arm_refused_o(),
      .ev_shot_o       (),
      .ev_overrun_o    (),
      .ev_sweep_end_o  (),
      .ev_abort_end_o  (),
      .armed_o         (),
      .busy_o          (),
      .next_ready_o    (),
      .held_o          (),
      .phase_o         (),
      .pos_o           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
