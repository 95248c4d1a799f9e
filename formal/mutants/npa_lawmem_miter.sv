// Miter of npa_lawmem against the mutant named by NPA_MUTANT, with the law and sequence RAMs cut.
module npa_lawmem_miter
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

  `NPA_MUTANT #(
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

  // MEMORIES CUT
  // The proof script removes the RAM wrappers and drives the read data of both copies from one
  // free input, which stands for any memory contents. Their requests must match in every
  // cycle, so the two memories would hold the same contents. A request field is compared
  // only when the RAM uses it.
  `define NPA_SAME_1RW(CE_A, CE_B, WE_A, WE_B, ADDR_A, ADDR_B, DATA_A, DATA_B) \
      ((CE_A) == (CE_B) && (!(CE_A) || ((WE_A) == (WE_B) && (ADDR_A) == (ADDR_B))) && \
       (!((CE_A) && (WE_A)) || (DATA_A) == (DATA_B)))

  logic [7:0] same_ram;

  for (genvar bank = 0; bank < 2; bank++) begin : g_cut
    logic original_law_we;
    logic mutant_law_we;
    logic original_seq_we;
    logic mutant_seq_we;

    assign original_law_we = !u_original.law_owned[bank] && u_original.ram_write;
    assign mutant_law_we = !u_mutant.law_owned[bank] && u_mutant.ram_write;
    assign original_seq_we = !u_original.seq_owned[bank] && u_original.ram_write;
    assign mutant_seq_we = !u_mutant.seq_owned[bank] && u_mutant.ram_write;

    assign same_ram[4*bank+0] = `NPA_SAME_1RW(
            u_original.g_bank[bank].knot_ce,
            u_mutant.g_bank[bank].knot_ce,
            original_law_we,
            mutant_law_we,
            u_original.g_bank[bank].knot_addr,
            u_mutant.g_bank[bank].knot_addr,
            u_original.knot_wrow,
            u_mutant.knot_wrow);
    assign same_ram[4*bank+1] = `NPA_SAME_1RW(
            u_original.g_bank[bank].txap_ce,
            u_mutant.g_bank[bank].txap_ce,
            original_law_we,
            mutant_law_we,
            u_original.g_bank[bank].txap_addr,
            u_mutant.g_bank[bank].txap_addr,
            u_original.txap_wrow,
            u_mutant.txap_wrow);
    assign same_ram[4*bank+2] = `NPA_SAME_1RW(
            u_original.g_bank[bank].hdr_ce,
            u_mutant.g_bank[bank].hdr_ce,
            original_law_we,
            mutant_law_we,
            u_original.g_bank[bank].hdr_addr,
            u_mutant.g_bank[bank].hdr_addr,
            u_original.hdr_wrow,
            u_mutant.hdr_wrow);
    assign same_ram[4*bank+3] = `NPA_SAME_1RW(
            u_original.g_bank[bank].seq_ce,
            u_mutant.g_bank[bank].seq_ce,
            original_seq_we,
            mutant_seq_we,
            u_original.g_bank[bank].seq_addr,
            u_mutant.g_bank[bank].seq_addr,
            u_original.wdata_q[15:0],
            u_mutant.wdata_q[15:0]);
  end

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
    assert (&same && &same_ram);
  end

endmodule
