// Miter of npa_txc_regs_mem against the mutant named by NPA_MUTANT, with the sequence tables cut.
module npa_txc_regs_mem_miter
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH        = 16,
    parameter int unsigned DAC_W      = 12,
    parameter int unsigned WAVE_DEPTH = 256,
    parameter int unsigned NLAW       = 32,

    localparam int unsigned LawW     = $clog2(NLAW),
    localparam int unsigned EntryW   = $clog2(2 * NLAW),
    localparam int unsigned LawRowW  = $clog2(NLAW / 2 * (NCH / 4)),
    localparam int unsigned WaveRowW = $clog2(WAVE_DEPTH / 4),
    localparam int unsigned ElemW    = $clog2(NCH),
    localparam int unsigned RowBits  = 4 * DAC_W,
    localparam int unsigned TabW     = LawW + TxcWaveIdxW
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       req_valid_i,
    input logic                       req_write_i,
    input logic           [AxiAw-3:0] req_word_i,
    input logic           [AxiDw-1:0] req_wdata_i,
    input logic         [AxiDw/8-1:0] req_wstrb_i,
    input logic                       running_i,
    input logic                 [1:0] banks_i,
    input logic                       table_i,
    input logic                       chan_busy_i,
    input logic                       law_gnt_i,
    input logic                       law_rvalid_i,
    input txc_law_entry_t       [3:0] law_rdata_i,
    input logic                       tab_re_i,
    input logic          [EntryW-1:0] tab_addr_i,
    input logic         [RowBits-1:0] wave_rdata_i
);

  // OUTPUTS OF BOTH COPIES
  logic                          original_hit;
  logic                          mutant_hit;
  logic                          original_resp_err;
  logic                          mutant_resp_err;
  logic           [   AxiDw-1:0] original_resp_rdata;
  logic           [   AxiDw-1:0] mutant_resp_rdata;
  logic                          original_ev_wave_err;
  logic                          mutant_ev_wave_err;
  logic                          original_law_req;
  logic                          mutant_law_req;
  logic                          original_law_we;
  logic                          mutant_law_we;
  logic                          original_law_bank;
  logic                          mutant_law_bank;
  logic           [ LawRowW-1:0] original_law_addr;
  logic           [ LawRowW-1:0] mutant_law_addr;
  txc_law_entry_t [         3:0] original_law_wdata;
  txc_law_entry_t [         3:0] mutant_law_wdata;
  logic           [    TabW-1:0] original_tab_rdata;
  logic           [    TabW-1:0] mutant_tab_rdata;
  logic                          original_wave_req;
  logic                          mutant_wave_req;
  logic                          original_wave_we;
  logic                          mutant_wave_we;
  logic                          original_wave_bcast;
  logic                          mutant_wave_bcast;
  logic           [   ElemW-1:0] original_wave_elem;
  logic           [   ElemW-1:0] mutant_wave_elem;
  logic           [WaveRowW-1:0] original_wave_row;
  logic           [WaveRowW-1:0] mutant_wave_row;
  logic           [ RowBits-1:0] original_wave_wdata;
  logic           [ RowBits-1:0] mutant_wave_wdata;

  npa_txc_regs_mem #(
      .NCH       (NCH),
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH),
      .NLAW      (NLAW)
  ) u_original (
      .*,
      .hit_o        (original_hit),
      .resp_err_o   (original_resp_err),
      .resp_rdata_o (original_resp_rdata),
      .ev_wave_err_o(original_ev_wave_err),
      .law_req_o    (original_law_req),
      .law_we_o     (original_law_we),
      .law_bank_o   (original_law_bank),
      .law_addr_o   (original_law_addr),
      .law_wdata_o  (original_law_wdata),
      .tab_rdata_o  (original_tab_rdata),
      .wave_req_o   (original_wave_req),
      .wave_we_o    (original_wave_we),
      .wave_bcast_o (original_wave_bcast),
      .wave_elem_o  (original_wave_elem),
      .wave_row_o   (original_wave_row),
      .wave_wdata_o (original_wave_wdata)
  );

  `NPA_MUTANT #(
      .NCH       (NCH),
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH),
      .NLAW      (NLAW)
  ) u_mutant (
      .*,
      .hit_o        (mutant_hit),
      .resp_err_o   (mutant_resp_err),
      .resp_rdata_o (mutant_resp_rdata),
      .ev_wave_err_o(mutant_ev_wave_err),
      .law_req_o    (mutant_law_req),
      .law_we_o     (mutant_law_we),
      .law_bank_o   (mutant_law_bank),
      .law_addr_o   (mutant_law_addr),
      .law_wdata_o  (mutant_law_wdata),
      .tab_rdata_o  (mutant_tab_rdata),
      .wave_req_o   (mutant_wave_req),
      .wave_we_o    (mutant_wave_we),
      .wave_bcast_o (mutant_wave_bcast),
      .wave_elem_o  (mutant_wave_elem),
      .wave_row_o   (mutant_wave_row),
      .wave_wdata_o (mutant_wave_wdata)
  );

  // TABLES CUT
  // The proof script removes the read register of each sequence table and gives both copies
  // the read data of one free input per table, which stands for any table contents. The
  // requests at the table ports must then match in every cycle, so the tables would hold the
  // same contents. A field is compared only when the table uses it. Only tables 0 and 1 are
  // compared, because a further table would drive an element of table_rdata that does not
  // exist, and its read data are discarded.
  logic [1:0] same_table;

  for (genvar index = 0; index < 2; index++) begin : g_cut
    logic              original_we;
    logic              mutant_we;
    logic [EntryW-1:0] original_waddr;
    logic [EntryW-1:0] mutant_waddr;
    logic [  TabW-1:0] original_wdata;
    logic [  TabW-1:0] mutant_wdata;
    logic              original_re;
    logic              mutant_re;
    logic [EntryW-1:0] original_raddr;
    logic [EntryW-1:0] mutant_raddr;

    assign original_we = u_original.g_table[index].u_table.we_i;
    assign mutant_we = u_mutant.g_table[index].u_table.we_i;
    assign original_waddr = u_original.g_table[index].u_table.waddr_i;
    assign mutant_waddr = u_mutant.g_table[index].u_table.waddr_i;
    assign original_wdata = u_original.g_table[index].u_table.wdata_i;
    assign mutant_wdata = u_mutant.g_table[index].u_table.wdata_i;
    assign original_re = u_original.g_table[index].u_table.re_i;
    assign mutant_re = u_mutant.g_table[index].u_table.re_i;
    assign original_raddr = u_original.g_table[index].u_table.raddr_i;
    assign mutant_raddr = u_mutant.g_table[index].u_table.raddr_i;

    assign same_table[index] = original_we == mutant_we && original_re == mutant_re &&
        (!original_we || (original_waddr == mutant_waddr && original_wdata == mutant_wdata)) &&
        (!original_re || original_raddr == mutant_raddr);
  end

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  logic [15:0] same;

  assign same[0]  = original_hit == mutant_hit;
  assign same[1]  = original_resp_err == mutant_resp_err;
  assign same[2]  = original_resp_rdata == mutant_resp_rdata;
  assign same[3]  = original_ev_wave_err == mutant_ev_wave_err;
  assign same[4]  = original_law_req == mutant_law_req;
  assign same[5]  = original_law_we == mutant_law_we;
  assign same[6]  = original_law_bank == mutant_law_bank;
  assign same[7]  = original_law_addr == mutant_law_addr;
  assign same[8]  = original_law_wdata == mutant_law_wdata;
  assign same[9]  = original_tab_rdata == mutant_tab_rdata;
  assign same[10] = original_wave_req == mutant_wave_req;
  assign same[11] = original_wave_we == mutant_wave_we;
  assign same[12] = original_wave_bcast == mutant_wave_bcast;
  assign same[13] = original_wave_elem == mutant_wave_elem;
  assign same[14] = original_wave_row == mutant_wave_row;
  assign same[15] = original_wave_wdata == mutant_wave_wdata;

  always_comb begin
    assert (&same && &same_table);
  end

endmodule
