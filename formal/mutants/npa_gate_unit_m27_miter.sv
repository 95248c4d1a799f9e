// Miter of npa_gate_unit against its mutant m27, with every output compared from reset.
module npa_gate_unit_m27_miter
  import npa_pkg::*;
  import npa_gate_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      sample_i,
    input logic                      end_i,
    input logic                      abort_i,
    input logic      [ GateIdxW-1:0] idx_i,
    input logic      [     EnvW-1:0] gained_i,
    input logic      [     EnvW-1:0] ungained_i,
    input logic                      trunc_i,
    input logic                      ovr_i,
    input logic                      clamp_i,
    input gate_cfg_t [    Ngate-1:0] cfg_i,
    input logic      [     LawW-1:0] law_i,
    input logic      [         15:0] entry_i,
    input logic      [ GateLenW-1:0] rec_len_i,
    input logic      [SpanLog2W-1:0] fit_span_log2_i,
    input logic                      res_take_i
);

  // OUTPUTS OF BOTH COPIES
  logic         original_open;
  logic         mutant_open;
  logic         original_complete;
  logic         mutant_complete;
  logic         original_last_sample;
  logic         mutant_last_sample;
  logic         original_res_valid;
  logic         mutant_res_valid;
  gate_result_t original_res;
  gate_result_t mutant_res;

  npa_gate_unit u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .sample_i       (sample_i),
      .end_i          (end_i),
      .abort_i        (abort_i),
      .idx_i          (idx_i),
      .gained_i       (gained_i),
      .ungained_i     (ungained_i),
      .trunc_i        (trunc_i),
      .ovr_i          (ovr_i),
      .clamp_i        (clamp_i),
      .cfg_i          (cfg_i),
      .law_i          (law_i),
      .entry_i        (entry_i),
      .rec_len_i      (rec_len_i),
      .fit_span_log2_i(fit_span_log2_i),
      .open_o         (original_open),
      .complete_o     (original_complete),
      .last_sample_o  (original_last_sample),
      .res_valid_o    (original_res_valid),
      .res_take_i     (res_take_i),
      .res_o          (original_res)
  );

  npa_gate_unit_m27 u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .sample_i       (sample_i),
      .end_i          (end_i),
      .abort_i        (abort_i),
      .idx_i          (idx_i),
      .gained_i       (gained_i),
      .ungained_i     (ungained_i),
      .trunc_i        (trunc_i),
      .ovr_i          (ovr_i),
      .clamp_i        (clamp_i),
      .cfg_i          (cfg_i),
      .law_i          (law_i),
      .entry_i        (entry_i),
      .rec_len_i      (rec_len_i),
      .fit_span_log2_i(fit_span_log2_i),
      .open_o         (mutant_open),
      .complete_o     (mutant_complete),
      .last_sample_o  (mutant_last_sample),
      .res_valid_o    (mutant_res_valid),
      .res_take_i     (res_take_i),
      .res_o          (mutant_res)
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
  logic [4:0] same;

  assign same[0] = original_open == mutant_open;
  assign same[1] = original_complete == mutant_complete;
  assign same[2] = original_last_sample == mutant_last_sample;
  assign same[3] = original_res_valid == mutant_res_valid;
  assign same[4] = original_res == mutant_res;

  always_comb begin
    assert (&same);
  end

endmodule
