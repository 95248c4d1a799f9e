// Miter of npa_tfm_out against the mutant named by NPA_MUTANT, with both aborts from one input.
module npa_tfm_out_miter
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH = 16,

    localparam int unsigned AccW = acc_width(NCH)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [OutShiftW-1:0] out_shift_i,
    input logic                 frame_ovr_i,
    input logic                 abort_i,       // the sequencer drives both aborts from one flop
    input logic                 in_valid_i,
    input logic [     AccW-1:0] in_i_i,
    input logic [     AccW-1:0] in_q_i,
    input pixel_tag_t           tag_i,
    input logic                 issue_beat_i,
    input logic                 m_img_tready_i
);

  // BOTH COPIES
  logic              original_issue_ok;
  logic [AxisDw-1:0] original_tdata;
  tuser_t            original_tuser;
  logic              original_tlast;
  logic              original_tvalid;
  logic              original_done;
  logic              original_frame_end;
  logic              original_drop;
  logic              original_empty;
  logic              mutant_issue_ok;
  logic [AxisDw-1:0] mutant_tdata;
  tuser_t            mutant_tuser;
  logic              mutant_tlast;
  logic              mutant_tvalid;
  logic              mutant_done;
  logic              mutant_frame_end;
  logic              mutant_drop;
  logic              mutant_empty;

  npa_tfm_out #(
      .NCH(NCH)
  ) u_original (
      .*,
      .proc_abort_i  (abort_i),
      .frame_abort_i (abort_i),
      .issue_ok_o    (original_issue_ok),
      .m_img_tdata_o (original_tdata),
      .m_img_tuser_o (original_tuser),
      .m_img_tlast_o (original_tlast),
      .m_img_tvalid_o(original_tvalid),
      .done_o        (original_done),
      .ev_frame_end_o(original_frame_end),
      .ev_drop_o     (original_drop),
      .empty_o       (original_empty)
  );

  `NPA_MUTANT #(
      .NCH(NCH)
  ) u_mutant (
      .*,
      .proc_abort_i  (abort_i),
      .frame_abort_i (abort_i),
      .issue_ok_o    (mutant_issue_ok),
      .m_img_tdata_o (mutant_tdata),
      .m_img_tuser_o (mutant_tuser),
      .m_img_tlast_o (mutant_tlast),
      .m_img_tvalid_o(mutant_tvalid),
      .done_o        (mutant_done),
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
  logic [8:0] same;

  assign same[0] = original_issue_ok == mutant_issue_ok;
  assign same[1] = original_tdata == mutant_tdata;
  assign same[2] = original_tuser == mutant_tuser;
  assign same[3] = original_tlast == mutant_tlast;
  assign same[4] = original_tvalid == mutant_tvalid;
  assign same[5] = original_done == mutant_done;
  assign same[6] = original_frame_end == mutant_frame_end;
  assign same[7] = original_drop == mutant_drop;
  assign same[8] = original_empty == mutant_empty;

  // FIFO RAM REQUESTS
  // The RAM is cut in the proof script, so its requests are compared here.
  logic same_ram;
  assign same_ram =
      u_original.u_fifo.g_ram.ram_write == u_mutant.u_fifo.g_ram.ram_write &&
      u_original.u_fifo.g_ram.ram_read == u_mutant.u_fifo.g_ram.ram_read &&
      (!u_original.u_fifo.g_ram.ram_write ||
       (u_original.u_fifo.g_ram.wptr_q == u_mutant.u_fifo.g_ram.wptr_q &&
        u_original.u_fifo.in_data_i == u_mutant.u_fifo.in_data_i)) &&
      (!u_original.u_fifo.g_ram.ram_read ||
       u_original.u_fifo.g_ram.rptr_q == u_mutant.u_fifo.g_ram.rptr_q);

  always_comb begin
    assert (&same && same_ram);
  end

endmodule
