// Miter of the law port units against the same units with the law memory named by NPA_MUTANT.
module npa_txc_lawport_m18_miter
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH            = 16,
    parameter int unsigned DAC_W          = 12,
    parameter int unsigned WAVE_DEPTH     = 256,
    parameter int unsigned NWAVE          = 2,
    parameter int unsigned NLAW           = 32,
    parameter int unsigned CLK_PER_SAMPLE = 2,

    localparam int unsigned LawW     = $clog2(NLAW),
    localparam int unsigned EntryW   = $clog2(2 * NLAW),
    localparam int unsigned BankRows = NLAW / 2 * (NCH / 4),
    localparam int unsigned LawRowW  = $clog2(BankRows),
    localparam int unsigned WaveRowW = $clog2(WAVE_DEPTH / 4),
    localparam int unsigned ElemW    = $clog2(NCH),
    localparam int unsigned RowBits  = 4 * DAC_W,
    localparam int unsigned TabW     = LawW + TxcWaveIdxW,
    localparam int unsigned LawBits  = 4 * $bits(txc_law_entry_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-LITE SLAVE
    input logic [  AxiAw-1:0] s_axil_awaddr_i,
    input logic               s_axil_awvalid_i,
    input logic [  AxiDw-1:0] s_axil_wdata_i,
    input logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input logic               s_axil_wvalid_i,
    input logic               s_axil_bready_i,
    input logic [  AxiAw-1:0] s_axil_araddr_i,
    input logic               s_axil_arvalid_i,
    input logic               s_axil_rready_i,

    // SEQUENCER
    input logic                   boundary_i,
    input logic                   ev_strobe_err_i,
    input logic                   ev_wdog_i,
    input logic                   ev_bank_i,
    input logic                   ev_clip_i,
    input logic                   ev_arm_refused_i,
    input logic                   ev_shot_i,
    input logic                   ev_overrun_i,
    input logic                   ev_sweep_end_i,
    input logic                   ev_abort_end_i,
    input logic                   armed_i,
    input logic                   busy_i,
    input logic                   next_ready_i,
    input logic                   held_i,
    input txc_phase_e             phase_i,
    input logic      [EntryW-1:0] pos_i,
    input logic                   tab_re_i,
    input logic      [EntryW-1:0] tab_addr_i,

    // FETCH ENTRY
    input logic                   fetch_start_i,
    input logic [       LawW-1:0] fetch_law_i,
    input logic [TxcWaveIdxW-1:0] fetch_select_i,

    // ELEMENTS
    input logic               chan_busy_i,
    input logic [RowBits-1:0] wave_rdata_i,

    // LAW MEMORY CONTENTS AT THE END OF THE RESET CYCLE
    input logic [1:0][BankRows-1:0][LawBits-1:0] law_contents_i,
    input logic [1:0][ LawBits-1:0]             law_rdata_i
);

  // BOTH CLUSTERS
  `define NPA_LAWPORT_CLUSTER(NAME, LAWMEM) \
    logic                                 NAME``_awready; \
    logic                                 NAME``_wready; \
    logic           [                1:0] NAME``_bresp; \
    logic                                 NAME``_bvalid; \
    logic                                 NAME``_arready; \
    logic           [          AxiDw-1:0] NAME``_rdata; \
    logic           [                1:0] NAME``_rresp; \
    logic                                 NAME``_rvalid; \
    txc_cfg_t                             NAME``_cfg; \
    logic           [               31:0] NAME``_prf_next; \
    txc_desc_t      [          NWAVE-1:0] NAME``_desc; \
    logic           [                1:0] NAME``_banks; \
    logic           [     TxcSeqLenW-1:0] NAME``_seq_len; \
    logic                                 NAME``_trig_ext; \
    logic                                 NAME``_continuous; \
    logic                                 NAME``_arm; \
    logic                                 NAME``_disarm; \
    logic                                 NAME``_abort; \
    logic                                 NAME``_law_req; \
    logic                                 NAME``_law_we; \
    logic                                 NAME``_law_bank; \
    logic           [        LawRowW-1:0] NAME``_law_addr; \
    txc_law_entry_t [                3:0] NAME``_law_wdata; \
    logic                                 NAME``_law_gnt; \
    logic                                 NAME``_law_rvalid; \
    txc_law_entry_t [                3:0] NAME``_law_rdata; \
    logic           [           TabW-1:0] NAME``_tab_rdata; \
    logic                                 NAME``_wave_req; \
    logic                                 NAME``_wave_we; \
    logic                                 NAME``_wave_bcast; \
    logic           [          ElemW-1:0] NAME``_wave_elem; \
    logic           [       WaveRowW-1:0] NAME``_wave_row; \
    logic           [        RowBits-1:0] NAME``_wave_wdata; \
    logic                                 NAME``_irq; \
    logic                                 NAME``_fetch_req; \
    logic                                 NAME``_fetch_bank; \
    logic           [        LawRowW-1:0] NAME``_fetch_addr; \
    logic                                 NAME``_fetch_rvalid; \
    txc_law_entry_t [                3:0] NAME``_fetch_rdata; \
    logic                                 NAME``_fetch_busy; \
    logic                                 NAME``_fetch_done; \
    logic                                 NAME``_fetch_skip; \
    logic                                 NAME``_load_valid; \
    logic           [  $clog2(NCH/4)-1:0] NAME``_load_group; \
    txc_load_t      [                3:0] NAME``_load; \
    npa_txc_regs #( \
        .NCH(NCH), .DAC_W(DAC_W), .WAVE_DEPTH(WAVE_DEPTH), .NWAVE(NWAVE), .NLAW(NLAW), \
        .CLK_PER_SAMPLE(CLK_PER_SAMPLE) \
    ) u_``NAME``_regs ( \
        .clk_i(clk_i), .rst_ni(rst_ni), \
        .s_axil_awaddr_i(s_axil_awaddr_i), .s_axil_awvalid_i(s_axil_awvalid_i), \
        .s_axil_awready_o(NAME``_awready), .s_axil_wdata_i(s_axil_wdata_i), \
        .s_axil_wstrb_i(s_axil_wstrb_i), .s_axil_wvalid_i(s_axil_wvalid_i), \
        .s_axil_wready_o(NAME``_wready), .s_axil_bresp_o(NAME``_bresp), \
        .s_axil_bvalid_o(NAME``_bvalid), .s_axil_bready_i(s_axil_bready_i), \
        .s_axil_araddr_i(s_axil_araddr_i), .s_axil_arvalid_i(s_axil_arvalid_i), \
        .s_axil_arready_o(NAME``_arready), .s_axil_rdata_o(NAME``_rdata), \
        .s_axil_rresp_o(NAME``_rresp), .s_axil_rvalid_o(NAME``_rvalid), \
        .s_axil_rready_i(s_axil_rready_i), \
        .cfg_o(NAME``_cfg), .prf_next_o(NAME``_prf_next), .desc_o(NAME``_desc), \
        .banks_o(NAME``_banks), .seq_len_o(NAME``_seq_len), .trig_ext_o(NAME``_trig_ext), \
        .continuous_o(NAME``_continuous), .arm_o(NAME``_arm), .disarm_o(NAME``_disarm), \
        .abort_o(NAME``_abort), .boundary_i(boundary_i), \
        .ev_strobe_err_i(ev_strobe_err_i), .ev_wdog_i(ev_wdog_i), .ev_bank_i(ev_bank_i), \
        .ev_clip_i(ev_clip_i), .ev_arm_refused_i(ev_arm_refused_i), .ev_shot_i(ev_shot_i), \
        .ev_overrun_i(ev_overrun_i), .ev_sweep_end_i(ev_sweep_end_i), \
        .ev_abort_end_i(ev_abort_end_i), .armed_i(armed_i), .busy_i(busy_i), \
        .next_ready_i(next_ready_i), .held_i(held_i), .phase_i(phase_i), .pos_i(pos_i), \
        .law_req_o(NAME``_law_req), .law_we_o(NAME``_law_we), .law_bank_o(NAME``_law_bank), \
        .law_addr_o(NAME``_law_addr), .law_wdata_o(NAME``_law_wdata), \
        .law_gnt_i(NAME``_law_gnt), .law_rvalid_i(NAME``_law_rvalid), \
        .law_rdata_i(NAME``_law_rdata), \
        .tab_re_i(tab_re_i), .tab_addr_i(tab_addr_i), .tab_rdata_o(NAME``_tab_rdata), \
        .chan_busy_i(chan_busy_i), .wave_req_o(NAME``_wave_req), .wave_we_o(NAME``_wave_we), \
        .wave_bcast_o(NAME``_wave_bcast), .wave_elem_o(NAME``_wave_elem), \
        .wave_row_o(NAME``_wave_row), .wave_wdata_o(NAME``_wave_wdata), \
        .wave_rdata_i(wave_rdata_i), .irq_o(NAME``_irq) \
    ); \
    LAWMEM #( \
        .NCH(NCH), .NLAW(NLAW) \
    ) u_``NAME``_law ( \
        .clk_i(clk_i), .rst_ni(rst_ni), \
        .fetch_req_i(NAME``_fetch_req), .fetch_bank_i(NAME``_fetch_bank), \
        .fetch_addr_i(NAME``_fetch_addr), \
        .fetch_rvalid_o(NAME``_fetch_rvalid), .fetch_rdata_o(NAME``_fetch_rdata), \
        .reg_req_i(NAME``_law_req), .reg_we_i(NAME``_law_we), .reg_bank_i(NAME``_law_bank), \
        .reg_addr_i(NAME``_law_addr), .reg_wdata_i(NAME``_law_wdata), \
        .reg_gnt_o(NAME``_law_gnt), .reg_rvalid_o(NAME``_law_rvalid), \
        .reg_rdata_o(NAME``_law_rdata) \
    ); \
    npa_txc_fetch #( \
        .NCH(NCH), .NWAVE(NWAVE), .NLAW(NLAW) \
    ) u_``NAME``_fetch ( \
        .clk_i(clk_i), .rst_ni(rst_ni), \
        .start_i(fetch_start_i), .entry_law_i(fetch_law_i), .entry_select_i(fetch_select_i), \
        .bank_allow_i(NAME``_banks), .desc_i(NAME``_desc), .busy_o(NAME``_fetch_busy), \
        .done_o(NAME``_fetch_done), .skip_o(NAME``_fetch_skip), \
        .fetch_req_o(NAME``_fetch_req), .fetch_bank_o(NAME``_fetch_bank), \
        .fetch_addr_o(NAME``_fetch_addr), .fetch_rvalid_i(NAME``_fetch_rvalid), \
        .fetch_rdata_i(NAME``_fetch_rdata), .load_valid_o(NAME``_load_valid), \
        .load_group_o(NAME``_load_group), .load_o(NAME``_load) \
    );

  `NPA_LAWPORT_CLUSTER(original, npa_txc_lawmem)
  `NPA_LAWPORT_CLUSTER(mutant, `NPA_MUTANT)

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // LAW MEMORY
  // The proof script removes both copies' bank RAMs. One set of contents stands for both,
  // because their writes are asserted equal, and each copy reads it through its own output
  // register. Contents and output registers start from free values at the end of the reset
  // cycle, which covers any write in that cycle.
  logic [1:0] same_write;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [BankRows-1:0][LawBits-1:0] contents_q;
    logic [ LawBits-1:0]              original_rdata_q;
    logic [ LawBits-1:0]              mutant_rdata_q;
    logic                             original_write;
    logic                             mutant_write;
    logic                             original_read;
    logic                             mutant_read;

    assign original_write = u_original_law.g_bank[bank].ce && u_original_law.g_bank[bank].we;
    assign mutant_write   = u_mutant_law.g_bank[bank].ce && u_mutant_law.g_bank[bank].we;
    assign original_read  = u_original_law.g_bank[bank].ce && !u_original_law.g_bank[bank].we;
    assign mutant_read    = u_mutant_law.g_bank[bank].ce && !u_mutant_law.g_bank[bank].we;

    assign same_write[bank] = original_write == mutant_write && (!original_write ||
        (u_original_law.g_bank[bank].addr == u_mutant_law.g_bank[bank].addr &&
         original_law_wdata == mutant_law_wdata));

    always_ff @(posedge clk_i) begin
      if (first_q) begin
        contents_q       <= law_contents_i[bank];
        original_rdata_q <= law_rdata_i[bank];
        mutant_rdata_q   <= law_rdata_i[bank];
      end else begin
        if (original_write) begin
          contents_q[u_original_law.g_bank[bank].addr] <= original_law_wdata;
        end
        if (original_read) begin
          original_rdata_q <= contents_q[u_original_law.g_bank[bank].addr];
        end
        if (mutant_read) begin
          mutant_rdata_q <= contents_q[u_mutant_law.g_bank[bank].addr];
        end
      end
    end
  end

  // The script drives each copy's bank read data from these, bank 0 in the upper half as slang
  // lays out an unpacked array.
  (* keep *) logic [2*LawBits-1:0] original_bank_rdata;
  (* keep *) logic [2*LawBits-1:0] mutant_bank_rdata;

  assign original_bank_rdata = {g_bank[0].original_rdata_q, g_bank[1].original_rdata_q};
  assign mutant_bank_rdata   = {g_bank[0].mutant_rdata_q, g_bank[1].mutant_rdata_q};

  // SEQUENCE TABLES
  // Both copies read the same free data, so their requests must match.
  logic [1:0] same_table;

  for (genvar index = 0; index < 2; index++) begin : g_table
    assign same_table[index] =
        u_original_regs.u_mem.g_table[index].re == u_mutant_regs.u_mem.g_table[index].re &&
        u_original_regs.u_mem.g_table[index].raddr == u_mutant_regs.u_mem.g_table[index].raddr;
  end

  // EQUAL OUTPUTS
  logic [30:0] same;

  assign same[0]  = original_awready == mutant_awready;
  assign same[1]  = original_wready == mutant_wready;
  assign same[2]  = original_bresp == mutant_bresp;
  assign same[3]  = original_bvalid == mutant_bvalid;
  assign same[4]  = original_arready == mutant_arready;
  assign same[5]  = original_rdata == mutant_rdata;
  assign same[6]  = original_rresp == mutant_rresp;
  assign same[7]  = original_rvalid == mutant_rvalid;
  assign same[8]  = original_cfg == mutant_cfg;
  assign same[9]  = original_prf_next == mutant_prf_next;
  assign same[10] = original_desc == mutant_desc;
  assign same[11] = original_banks == mutant_banks;
  assign same[12] = original_seq_len == mutant_seq_len;
  assign same[13] = original_trig_ext == mutant_trig_ext;
  assign same[14] = original_continuous == mutant_continuous;
  assign same[15] = original_arm == mutant_arm;
  assign same[16] = original_disarm == mutant_disarm;
  assign same[17] = original_abort == mutant_abort;
  assign same[18] = original_tab_rdata == mutant_tab_rdata;
  assign same[19] = original_wave_req == mutant_wave_req;
  assign same[20] = original_wave_we == mutant_wave_we;
  assign same[21] = original_wave_bcast == mutant_wave_bcast;
  assign same[22] = original_wave_elem == mutant_wave_elem &&
      original_wave_row == mutant_wave_row && original_wave_wdata == mutant_wave_wdata;
  assign same[23] = original_irq == mutant_irq;
  assign same[24] = original_fetch_busy == mutant_fetch_busy;
  assign same[25] = original_fetch_done == mutant_fetch_done;
  assign same[26] = original_fetch_skip == mutant_fetch_skip;
  assign same[27] = original_load_valid == mutant_load_valid;
  assign same[28] = original_load_group == mutant_load_group && original_load == mutant_load;
  assign same[29] = &same_write;
  assign same[30] = &same_table &&
      u_original_regs.u_mem.seq_access == u_mutant_regs.u_mem.seq_access &&
      u_original_regs.u_mem.seq_table_q == u_mutant_regs.u_mem.seq_table_q &&
      u_original_regs.u_mem.seq_entry_q == u_mutant_regs.u_mem.seq_entry_q;

  always_comb begin
    if (!first_q) begin
      assert (&same);
    end
  end

endmodule
