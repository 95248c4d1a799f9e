// Miter of npa_gate_unit against its mutant m27, with every output compared from reset.
module npa_gate_unit_m27_miter
  import npa_pkg::*;
#(
    parameter int unsigned IDX_W = 14,
    parameter int unsigned LEN_W = 15
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic sample_i,
    input logic end_i,
    input logic abort_i,
    input logic [IDX_W-1:0] idx_i,
    input logic [EnvW-1:0] gained_i,
    input logic [EnvW-1:0] ungained_i,
    input logic trunc_i,
    input logic ovr_i,
    input logic clamp_i,
    input gate_cfg_t [Ngate-1:0] cfg_i,
    input logic [LawW-1:0] law_i,
    input logic [15:0] entry_i,
    input logic [LEN_W-1:0] rec_len_i,
    input logic res_take_i
);

  // OUTPUTS OF BOTH COPIES
  logic original_open;
  logic mutant_open;
  logic original_complete;
  logic mutant_complete;
  logic original_last_sample;
  logic mutant_last_sample;
  logic original_res_valid;
  logic mutant_res_valid;
  logic original_res_abort;
  logic mutant_res_abort;
  logic original_res_trunc;
  logic mutant_res_trunc;
  logic original_res_ovr;
  logic mutant_res_ovr;
  logic original_res_clamp;
  logic mutant_res_clamp;
  logic [LawW-1:0] original_res_law;
  logic [LawW-1:0] mutant_res_law;
  logic [15:0] original_res_entry;
  logic [15:0] mutant_res_entry;
  logic [LEN_W-1:0] original_res_len;
  logic [LEN_W-1:0] mutant_res_len;
  logic [Ngate-1:0] original_res_open;
  logic [Ngate-1:0] mutant_res_open;
  logic [Ngate-1:0] original_res_crossed;
  logic [Ngate-1:0] mutant_res_crossed;
  logic [Ngate-1:0] original_res_cross_first;
  logic [Ngate-1:0] mutant_res_cross_first;
  logic [Ngate-1:0][IDX_W-1:0] original_res_cross_idx;
  logic [Ngate-1:0][IDX_W-1:0] mutant_res_cross_idx;
  logic [Ngate-1:0][EnvW:0] original_res_cross_num;
  logic [Ngate-1:0][EnvW:0] mutant_res_cross_num;
  logic [Ngate-1:0][EnvW-1:0] original_res_cross_den;
  logic [Ngate-1:0][EnvW-1:0] mutant_res_cross_den;
  logic [Ngate-1:0][EnvW-1:0] original_res_peak_e;
  logic [Ngate-1:0][EnvW-1:0] mutant_res_peak_e;
  logic [Ngate-1:0][IDX_W-1:0] original_res_peak_idx;
  logic [Ngate-1:0][IDX_W-1:0] mutant_res_peak_idx;
  logic [Ngate-1:0] original_res_fit_valid;
  logic [Ngate-1:0] mutant_res_fit_valid;
  logic [Ngate-1:0][IDX_W-1:0] original_res_fit_idx;
  logic [Ngate-1:0][IDX_W-1:0] mutant_res_fit_idx;
  logic [Ngate-1:0][EnvW-1:0] original_res_fit_a;
  logic [Ngate-1:0][EnvW-1:0] mutant_res_fit_a;
  logic [Ngate-1:0][EnvW-1:0] original_res_fit_b;
  logic [Ngate-1:0][EnvW-1:0] mutant_res_fit_b;
  logic [Ngate-1:0][EnvW-1:0] original_res_fit_e;
  logic [Ngate-1:0][EnvW-1:0] mutant_res_fit_e;
  logic [$clog2(Nmax+1)-1:0] original_res_max_count;
  logic [$clog2(Nmax+1)-1:0] mutant_res_max_count;
  logic [Nmax-1:0][EnvW-1:0] original_res_max_e;
  logic [Nmax-1:0][EnvW-1:0] mutant_res_max_e;
  logic [Nmax-1:0][IDX_W-1:0] original_res_max_idx;
  logic [Nmax-1:0][IDX_W-1:0] mutant_res_max_idx;

  npa_gate_unit #(
      .IDX_W(IDX_W),
      .LEN_W(LEN_W)
  ) u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .sample_i(sample_i),
      .end_i(end_i),
      .abort_i(abort_i),
      .idx_i(idx_i),
      .gained_i(gained_i),
      .ungained_i(ungained_i),
      .trunc_i(trunc_i),
      .ovr_i(ovr_i),
      .clamp_i(clamp_i),
      .cfg_i(cfg_i),
      .law_i(law_i),
      .entry_i(entry_i),
      .rec_len_i(rec_len_i),
      .res_take_i(res_take_i),
      .open_o(original_open),
      .complete_o(original_complete),
      .last_sample_o(original_last_sample),
      .res_valid_o(original_res_valid),
      .res_abort_o(original_res_abort),
      .res_trunc_o(original_res_trunc),
      .res_ovr_o(original_res_ovr),
      .res_clamp_o(original_res_clamp),
      .res_law_o(original_res_law),
      .res_entry_o(original_res_entry),
      .res_len_o(original_res_len),
      .res_open_o(original_res_open),
      .res_crossed_o(original_res_crossed),
      .res_cross_first_o(original_res_cross_first),
      .res_cross_idx_o(original_res_cross_idx),
      .res_cross_num_o(original_res_cross_num),
      .res_cross_den_o(original_res_cross_den),
      .res_peak_e_o(original_res_peak_e),
      .res_peak_idx_o(original_res_peak_idx),
      .res_fit_valid_o(original_res_fit_valid),
      .res_fit_idx_o(original_res_fit_idx),
      .res_fit_a_o(original_res_fit_a),
      .res_fit_b_o(original_res_fit_b),
      .res_fit_e_o(original_res_fit_e),
      .res_max_count_o(original_res_max_count),
      .res_max_e_o(original_res_max_e),
      .res_max_idx_o(original_res_max_idx)
  );

  npa_gate_unit_m27 #(
      .IDX_W(IDX_W),
      .LEN_W(LEN_W)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .sample_i(sample_i),
      .end_i(end_i),
      .abort_i(abort_i),
      .idx_i(idx_i),
      .gained_i(gained_i),
      .ungained_i(ungained_i),
      .trunc_i(trunc_i),
      .ovr_i(ovr_i),
      .clamp_i(clamp_i),
      .cfg_i(cfg_i),
      .law_i(law_i),
      .entry_i(entry_i),
      .rec_len_i(rec_len_i),
      .res_take_i(res_take_i),
      .open_o(mutant_open),
      .complete_o(mutant_complete),
      .last_sample_o(mutant_last_sample),
      .res_valid_o(mutant_res_valid),
      .res_abort_o(mutant_res_abort),
      .res_trunc_o(mutant_res_trunc),
      .res_ovr_o(mutant_res_ovr),
      .res_clamp_o(mutant_res_clamp),
      .res_law_o(mutant_res_law),
      .res_entry_o(mutant_res_entry),
      .res_len_o(mutant_res_len),
      .res_open_o(mutant_res_open),
      .res_crossed_o(mutant_res_crossed),
      .res_cross_first_o(mutant_res_cross_first),
      .res_cross_idx_o(mutant_res_cross_idx),
      .res_cross_num_o(mutant_res_cross_num),
      .res_cross_den_o(mutant_res_cross_den),
      .res_peak_e_o(mutant_res_peak_e),
      .res_peak_idx_o(mutant_res_peak_idx),
      .res_fit_valid_o(mutant_res_fit_valid),
      .res_fit_idx_o(mutant_res_fit_idx),
      .res_fit_a_o(mutant_res_fit_a),
      .res_fit_b_o(mutant_res_fit_b),
      .res_fit_e_o(mutant_res_fit_e),
      .res_max_count_o(mutant_res_max_count),
      .res_max_e_o(mutant_res_max_e),
      .res_max_idx_o(mutant_res_max_idx)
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
  logic [26:0] same;

  assign same[0]  = original_open == mutant_open;
  assign same[1]  = original_complete == mutant_complete;
  assign same[2]  = original_last_sample == mutant_last_sample;
  assign same[3]  = original_res_valid == mutant_res_valid;
  assign same[4]  = original_res_abort == mutant_res_abort;
  assign same[5]  = original_res_trunc == mutant_res_trunc;
  assign same[6]  = original_res_ovr == mutant_res_ovr;
  assign same[7]  = original_res_clamp == mutant_res_clamp;
  assign same[8]  = original_res_law == mutant_res_law;
  assign same[9]  = original_res_entry == mutant_res_entry;
  assign same[10] = original_res_len == mutant_res_len;
  assign same[11] = original_res_open == mutant_res_open;
  assign same[12] = original_res_crossed == mutant_res_crossed;
  assign same[13] = original_res_cross_first == mutant_res_cross_first;
  assign same[14] = original_res_cross_idx == mutant_res_cross_idx;
  assign same[15] = original_res_cross_num == mutant_res_cross_num;
  assign same[16] = original_res_cross_den == mutant_res_cross_den;
  assign same[17] = original_res_peak_e == mutant_res_peak_e;
  assign same[18] = original_res_peak_idx == mutant_res_peak_idx;
  assign same[19] = original_res_fit_valid == mutant_res_fit_valid;
  assign same[20] = original_res_fit_idx == mutant_res_fit_idx;
  assign same[21] = original_res_fit_a == mutant_res_fit_a;
  assign same[22] = original_res_fit_b == mutant_res_fit_b;
  assign same[23] = original_res_fit_e == mutant_res_fit_e;
  assign same[24] = original_res_max_count == mutant_res_max_count;
  assign same[25] = original_res_max_e == mutant_res_max_e;
  assign same[26] = original_res_max_idx == mutant_res_max_idx;

  always_comb begin
    assert (&same);
  end

endmodule
