// Miter of npa_lawmem against its mutant m14, with every output compared from reset.
module npa_lawmem_m14_miter
  import npa_pkg::*;
#(
    parameter int unsigned NCH  = 64,
    parameter int unsigned NLAW = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input sweep_cfg_t sweep_i,
    input logic swap_i,
    input logic acc_valid_i,
    input logic acc_write_i,
    input logic [AxiAw-1:0] acc_addr_i,
    input logic [AxiDw-1:0] acc_wdata_i,
    input logic [AxiDw/8-1:0] acc_wstrb_i,
    input logic seq_rd_valid_i,
    input logic [LawW-1:0] seq_rd_addr_i,
    input logic hdr_rd_valid_i,
    input logic [LawW-1:0] hdr_rd_law_i,
    input logic txap_rd_valid_i,
    input logic [LawW-1:0] txap_rd_law_i,
    input logic knot_rd_valid_i,
    input logic [LawW-1:0] knot_rd_law_i,
    input logic [KnotIdxW-1:0] knot_rd_idx_i
);

  // OUTPUTS OF BOTH COPIES
  logic original_acc_done;
  logic mutant_acc_done;
  logic original_acc_err;
  logic mutant_acc_err;
  logic [AxiDw-1:0] original_acc_rdata;
  logic [AxiDw-1:0] mutant_acc_rdata;
  logic original_busy;
  logic mutant_busy;
  seq_entry_t original_seq_rd_data;
  seq_entry_t mutant_seq_rd_data;
  logic [HeaderW-1:0] original_hdr_rd_data;
  logic [HeaderW-1:0] mutant_hdr_rd_data;
  logic [NCH-1:0][31:0] original_txap_rd_data;
  logic [NCH-1:0][31:0] mutant_txap_rd_data;
  logic [NCH-1:0][63:0] original_knot_rd_data;
  logic [NCH-1:0][63:0] mutant_knot_rd_data;

  npa_lawmem #(
      .NCH (NCH),
      .NLAW(NLAW)
  ) u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sweep_i(sweep_i),
      .swap_i(swap_i),
      .acc_valid_i(acc_valid_i),
      .acc_write_i(acc_write_i),
      .acc_addr_i(acc_addr_i),
      .acc_wdata_i(acc_wdata_i),
      .acc_wstrb_i(acc_wstrb_i),
      .seq_rd_valid_i(seq_rd_valid_i),
      .seq_rd_addr_i(seq_rd_addr_i),
      .hdr_rd_valid_i(hdr_rd_valid_i),
      .hdr_rd_law_i(hdr_rd_law_i),
      .txap_rd_valid_i(txap_rd_valid_i),
      .txap_rd_law_i(txap_rd_law_i),
      .knot_rd_valid_i(knot_rd_valid_i),
      .knot_rd_law_i(knot_rd_law_i),
      .knot_rd_idx_i(knot_rd_idx_i),
      .acc_done_o(original_acc_done),
      .acc_err_o(original_acc_err),
      .acc_rdata_o(original_acc_rdata),
      .busy_o(original_busy),
      .seq_rd_data_o(original_seq_rd_data),
      .hdr_rd_data_o(original_hdr_rd_data),
      .txap_rd_data_o(original_txap_rd_data),
      .knot_rd_data_o(original_knot_rd_data)
  );

  npa_lawmem_m14 #(
      .NCH (NCH),
      .NLAW(NLAW)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sweep_i(sweep_i),
      .swap_i(swap_i),
      .acc_valid_i(acc_valid_i),
      .acc_write_i(acc_write_i),
      .acc_addr_i(acc_addr_i),
      .acc_wdata_i(acc_wdata_i),
      .acc_wstrb_i(acc_wstrb_i),
      .seq_rd_valid_i(seq_rd_valid_i),
      .seq_rd_addr_i(seq_rd_addr_i),
      .hdr_rd_valid_i(hdr_rd_valid_i),
      .hdr_rd_law_i(hdr_rd_law_i),
      .txap_rd_valid_i(txap_rd_valid_i),
      .txap_rd_law_i(txap_rd_law_i),
      .knot_rd_valid_i(knot_rd_valid_i),
      .knot_rd_law_i(knot_rd_law_i),
      .knot_rd_idx_i(knot_rd_idx_i),
      .acc_done_o(mutant_acc_done),
      .acc_err_o(mutant_acc_err),
      .acc_rdata_o(mutant_acc_rdata),
      .busy_o(mutant_busy),
      .seq_rd_data_o(mutant_seq_rd_data),
      .hdr_rd_data_o(mutant_hdr_rd_data),
      .txap_rd_data_o(mutant_txap_rd_data),
      .knot_rd_data_o(mutant_knot_rd_data)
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
  logic [7:0] same;

  assign same[0] = original_acc_done == mutant_acc_done;
  assign same[1] = original_acc_err == mutant_acc_err;
  assign same[2] = original_acc_rdata == mutant_acc_rdata;
  assign same[3] = original_busy == mutant_busy;
  assign same[4] = original_seq_rd_data == mutant_seq_rd_data;
  assign same[5] = original_hdr_rd_data == mutant_hdr_rd_data;
  assign same[6] = original_txap_rd_data == mutant_txap_rd_data;
  assign same[7] = original_knot_rd_data == mutant_knot_rd_data;

  always_comb begin
    assert (&same);
  end

endmodule
