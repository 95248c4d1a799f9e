// Law memory in two banks and the two sequence tables, shared by the engine and AXI.
`include "npa_assert.svh"

module npa_lawmem
  import npa_pkg::*;
#(
    parameter int unsigned NCH  = 64,
    parameter int unsigned NLAW = 256
) (
    input logic       clk_i,
    input logic       rst_ni,
    input sweep_cfg_t sweep_i,
    input logic       swap_i,

    // AXI ACCESS
    input  logic               acc_valid_i,
    input  logic               acc_write_i,
    input  logic [  AxiAw-1:0] acc_addr_i,
    input  logic [  AxiDw-1:0] acc_wdata_i,
    input  logic [AxiDw/8-1:0] acc_wstrb_i,
    output logic               acc_done_o,
    output logic               acc_err_o,
    output logic [  AxiDw-1:0] acc_rdata_o,
    output logic               busy_o,

    // ENGINE READ PORTS
    input  logic                            seq_rd_valid_i,
    input  logic       [    LawW-1:0]       seq_rd_addr_i,
    output seq_entry_t                      seq_rd_data_o,
    input  logic                            hdr_rd_valid_i,
    input  logic       [    LawW-1:0]       hdr_rd_law_i,
    output logic       [ HeaderW-1:0]       hdr_rd_data_o,
    input  logic                            txap_rd_valid_i,
    input  logic       [    LawW-1:0]       txap_rd_law_i,
    output logic       [     NCH-1:0][31:0] txap_rd_data_o,
    input  logic                            knot_rd_valid_i,
    input  logic       [    LawW-1:0]       knot_rd_law_i,
    input  logic       [KnotIdxW-1:0]       knot_rd_idx_i,
    output logic       [     NCH-1:0][63:0] knot_rd_data_o
);

  localparam int unsigned BankLaws = NLAW / 2;
  localparam int unsigned LocalW = $clog2(BankLaws);
  localparam int unsigned BankBit = LocalW;
  localparam int unsigned LawIdxW = LocalW + 1;
  localparam int unsigned KnotRows = BankLaws * KnotN;
  localparam int unsigned KnotAw = $clog2(KnotRows);
  localparam int unsigned SeqAw = $clog2(NLAW);
  localparam int unsigned KnotRowW = NCH * 64;
  localparam int unsigned TxapRowW = NCH * 32;
  localparam int unsigned SeqW = 16;
  localparam int unsigned WordIdxW = 8;  // 32-bit word within a row, up to 256 words
  localparam int unsigned SettleW = 5;

  // A bank that leaves use at a swap stays away from AXI for this many cycles, so that a
  // tail read of the last shot still sees the data it requested.
  localparam logic [SettleW-1:0] SwapSettle = SettleW'(16);

  typedef enum logic [1:0] {
    MemKnot,
    MemTxap,
    MemHdr,
    MemSeq
  } mem_kind_e;

  typedef enum logic [1:0] {
    LmIdle,
    LmWait,
    LmData,
    LmDone
  } lm_state_e;

  // ACCESS DECODE
  logic                     dec_law_space;
  logic      [    LawW-1:0] dec_law;
  logic      [        13:0] dec_offset;
  logic                     dec_mapped;
  logic                     dec_in_use;
  mem_kind_e                dec_kind;
  logic                     dec_bank;
  logic      [  KnotAw-1:0] dec_row;
  logic      [WordIdxW-1:0] dec_word;
  logic      [  LocalW-1:0] dec_local;
  logic      [         6:0] dec_lane;
  logic      [         7:0] dec_entry;
  logic                     dec_err;

  always_comb begin
    dec_law_space = acc_addr_i[AxiAw-1];
    dec_law       = acc_addr_i[LawWindowShift+:LawW];
    dec_offset    = acc_addr_i[LawWindowShift-1:0];
    dec_local     = dec_law[LocalW-1:0];
    dec_lane      = '0;
    dec_entry     = acc_addr_i[9:2];
    dec_kind      = MemSeq;
    dec_bank      = 1'b0;
    dec_row       = '0;
    dec_word      = '0;
    dec_mapped    = 1'b0;
    dec_in_use    = 1'b0;

    if (dec_law_space) begin
      dec_bank   = dec_law[BankBit];
      dec_in_use = sweep_i.banks[dec_bank];
      if (!dec_offset[13]) begin
        dec_kind   = MemKnot;
        dec_lane   = dec_offset[9:3];
        dec_row    = KnotAw'({dec_local, dec_offset[12:10]});
        dec_word   = {dec_lane, dec_offset[2]};
        dec_mapped = 32'(dec_lane) < NCH;
      end else if (dec_offset[13:9] == 5'b10000) begin
        dec_kind   = MemTxap;
        dec_lane   = dec_offset[8:2];
        dec_row    = KnotAw'(dec_local);
        dec_word   = WordIdxW'(dec_lane);
        dec_mapped = 32'(dec_lane) < NCH;
      end else if (dec_offset[13:6] == 8'h88) begin
        dec_kind   = MemHdr;
        dec_row    = KnotAw'(dec_local);
        dec_word   = WordIdxW'(dec_offset[5:2]);
        dec_mapped = 1'b1;
      end
      dec_mapped = dec_mapped && 32'(dec_law) < NLAW;
    end else begin
      // The register file only sends the sequence table window here.
      dec_kind   = MemSeq;
      dec_bank   = acc_addr_i[10];
      dec_row    = KnotAw'(dec_entry[SeqAw-1:0]);
      dec_mapped = 32'(dec_entry) < NLAW;
      dec_in_use = sweep_i.table_sel == dec_bank && sweep_i.seq_len != '0;
    end

    dec_err = !dec_mapped || dec_in_use || (acc_write_i && acc_wstrb_i != '1);
  end

  logic unused_offset;
  assign unused_offset = ^dec_offset[1:0];

  // ACCESS STATE
  lm_state_e                state_q;
  lm_state_e                state_d;
  logic                     write_q;
  mem_kind_e                kind_q;
  logic                     bank_q;
  logic      [  KnotAw-1:0] row_q;
  logic      [WordIdxW-1:0] word_q;
  logic      [   AxiDw-1:0] wdata_q;
  logic                     err_q;
  logic                     done_q;
  logic      [   AxiDw-1:0] rdata_q;
  logic      [   AxiDw-1:0] rdata_d;
  logic      [ SettleW-1:0] settle_q;
  logic                     ram_read;
  logic                     ram_write;
  logic                     axi_ce;

  assign ram_read  = state_q == LmWait && settle_q == '0;
  assign ram_write = state_q == LmData && write_q;
  assign axi_ce    = ram_read || ram_write;

  always_comb begin
    state_d = state_q;
    case (state_q)
      LmIdle: begin
        if (acc_valid_i) begin
          state_d = dec_err ? LmDone : LmWait;
        end
      end
      LmWait: begin
        if (settle_q == '0) begin
          state_d = LmData;
        end
      end
      LmData:  state_d = LmDone;
      LmDone:  state_d = LmIdle;
      default: state_d = LmIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LmIdle;
      write_q  <= 1'b0;
      kind_q   <= MemSeq;
      bank_q   <= 1'b0;
      row_q    <= '0;
      word_q   <= '0;
      wdata_q  <= '0;
      err_q    <= 1'b0;
      done_q   <= 1'b0;
      rdata_q  <= '0;
      settle_q <= '0;
    end else begin
      state_q <= state_d;
      done_q  <= state_d == LmDone;
      rdata_q <= rdata_d;
      if (state_q == LmIdle && acc_valid_i) begin
        write_q <= acc_write_i;
        kind_q  <= dec_kind;
        bank_q  <= dec_bank;
        row_q   <= dec_row;
        word_q  <= dec_word;
        wdata_q <= acc_wdata_i;
        err_q   <= dec_err;
      end
      if (swap_i) begin
        settle_q <= SwapSettle;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign busy_o      = state_q != LmIdle || acc_valid_i;
  assign acc_done_o  = done_q;
  assign acc_err_o   = err_q;
  assign acc_rdata_o = rdata_q;

  // ENGINE REQUESTS
  logic               seq_req_q;
  logic               seq_tbl_q;
  logic               seq_sel_q;
  logic [  SeqAw-1:0] seq_addr_q;
  logic               hdr_req_q;
  logic               hdr_bank_q;
  logic               hdr_sel_q;
  logic [ LocalW-1:0] hdr_addr_q;
  logic               txap_req_q;
  logic               txap_bank_q;
  logic               txap_sel_q;
  logic [ LocalW-1:0] txap_addr_q;
  logic               knot_req_q;
  logic               knot_bank_q;
  logic               knot_sel_q;
  logic [ KnotAw-1:0] knot_addr_q;
  logic [LawIdxW-1:0] hdr_law;
  logic [LawIdxW-1:0] txap_law;
  logic [LawIdxW-1:0] knot_law;

  assign hdr_law  = hdr_rd_law_i[LawIdxW-1:0];
  assign txap_law = txap_rd_law_i[LawIdxW-1:0];
  assign knot_law = knot_rd_law_i[LawIdxW-1:0];

  // Law numbers carry bits above NLAW in small builds, and those are ignored.
  logic unused_law_bits;
  assign unused_law_bits = ^{seq_rd_addr_i, hdr_rd_law_i, txap_rd_law_i, knot_rd_law_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_req_q   <= 1'b0;
      seq_tbl_q   <= 1'b0;
      seq_sel_q   <= 1'b0;
      seq_addr_q  <= '0;
      hdr_req_q   <= 1'b0;
      hdr_bank_q  <= 1'b0;
      hdr_sel_q   <= 1'b0;
      hdr_addr_q  <= '0;
      txap_req_q  <= 1'b0;
      txap_bank_q <= 1'b0;
      txap_sel_q  <= 1'b0;
      txap_addr_q <= '0;
      knot_req_q  <= 1'b0;
      knot_bank_q <= 1'b0;
      knot_sel_q  <= 1'b0;
      knot_addr_q <= '0;
    end else begin
      seq_req_q  <= seq_rd_valid_i;
      hdr_req_q  <= hdr_rd_valid_i;
      txap_req_q <= txap_rd_valid_i;
      knot_req_q <= knot_rd_valid_i;
      if (seq_rd_valid_i) begin
        seq_tbl_q  <= sweep_i.table_sel;
        seq_addr_q <= seq_rd_addr_i[SeqAw-1:0];
      end
      if (hdr_rd_valid_i) begin
        hdr_bank_q <= hdr_law[BankBit];
        hdr_addr_q <= hdr_law[LocalW-1:0];
      end
      if (txap_rd_valid_i) begin
        txap_bank_q <= txap_law[BankBit];
        txap_addr_q <= txap_law[LocalW-1:0];
      end
      if (knot_rd_valid_i) begin
        knot_bank_q <= knot_law[BankBit];
        knot_addr_q <= {knot_law[LocalW-1:0], knot_rd_idx_i};
      end
      if (seq_req_q) begin
        seq_sel_q <= seq_tbl_q;
      end
      if (hdr_req_q) begin
        hdr_sel_q <= hdr_bank_q;
      end
      if (txap_req_q) begin
        txap_sel_q <= txap_bank_q;
      end
      if (knot_req_q) begin
        knot_sel_q <= knot_bank_q;
      end
    end
  end

  // MEMORIES
  logic [         1:0][KnotRowW-1:0] knot_rdata;
  logic [         1:0][TxapRowW-1:0] txap_rdata;
  logic [         1:0][ HeaderW-1:0] hdr_rdata;
  logic [         1:0][    SeqW-1:0] seq_rdata;
  logic [KnotRowW-1:0]               knot_wrow;
  logic [TxapRowW-1:0]               txap_wrow;
  logic [ HeaderW-1:0]               hdr_wrow;
  logic [         1:0]               law_owned;
  logic [         1:0]               seq_owned;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam logic BankId = 1'(bank);

    logic              axi_hit;
    logic              knot_ce;
    logic [KnotAw-1:0] knot_addr;
    logic              txap_ce;
    logic [LocalW-1:0] txap_addr;
    logic              hdr_ce;
    logic [LocalW-1:0] hdr_addr;
    logic              seq_ce;
    logic [ SeqAw-1:0] seq_addr;

    // A RAM belongs to the engine while the active configuration uses it, else to AXI.
    assign law_owned[bank] = sweep_i.banks[bank];
    assign seq_owned[bank] = sweep_i.table_sel == BankId && sweep_i.seq_len != '0;
    assign axi_hit = axi_ce && bank_q == BankId;

    always_comb begin
      if (law_owned[bank]) begin
        knot_ce   = knot_req_q && knot_bank_q == BankId;
        knot_addr = knot_addr_q;
        txap_ce   = txap_req_q && txap_bank_q == BankId;
        txap_addr = txap_addr_q;
        hdr_ce    = hdr_req_q && hdr_bank_q == BankId;
        hdr_addr  = hdr_addr_q;
      end else begin
        knot_ce   = axi_hit && kind_q == MemKnot;
        knot_addr = row_q;
        txap_ce   = axi_hit && kind_q == MemTxap;
        txap_addr = row_q[LocalW-1:0];
        hdr_ce    = axi_hit && kind_q == MemHdr;
        hdr_addr  = row_q[LocalW-1:0];
      end
      if (seq_owned[bank]) begin
        seq_ce   = seq_req_q && seq_tbl_q == BankId;
        seq_addr = seq_addr_q;
      end else begin
        seq_ce   = axi_hit && kind_q == MemSeq;
        seq_addr = row_q[SeqAw-1:0];
      end
    end

    npa_ram_1rw #(
        .WIDTH(KnotRowW),
        .DEPTH(KnotRows)
    ) u_knot_ram (
        .clk_i  (clk_i),
        .ce_i   (knot_ce),
        .we_i   (!law_owned[bank] && ram_write),
        .addr_i (knot_addr),
        .wdata_i(knot_wrow),
        .rdata_o(knot_rdata[bank])
    );

    npa_ram_1rw #(
        .WIDTH(TxapRowW),
        .DEPTH(BankLaws)
    ) u_txap_ram (
        .clk_i  (clk_i),
        .ce_i   (txap_ce),
        .we_i   (!law_owned[bank] && ram_write),
        .addr_i (txap_addr),
        .wdata_i(txap_wrow),
        .rdata_o(txap_rdata[bank])
    );

    npa_ram_1rw #(
        .WIDTH(HeaderW),
        .DEPTH(BankLaws)
    ) u_hdr_ram (
        .clk_i  (clk_i),
        .ce_i   (hdr_ce),
        .we_i   (!law_owned[bank] && ram_write),
        .addr_i (hdr_addr),
        .wdata_i(hdr_wrow),
        .rdata_o(hdr_rdata[bank])
    );

    npa_ram_1rw #(
        .WIDTH(SeqW),
        .DEPTH(NLAW)
    ) u_seq_ram (
        .clk_i  (clk_i),
        .ce_i   (seq_ce),
        .we_i   (!seq_owned[bank] && ram_write),
        .addr_i (seq_addr),
        .wdata_i(wdata_q[SeqW-1:0]),
        .rdata_o(seq_rdata[bank])
    );
  end

  // READ-MODIFY-WRITE
  // The macros have no write mask, so a word write reads the row and writes it back merged.
  always_comb begin
    knot_wrow                     = knot_rdata[bank_q];
    knot_wrow[32*word_q+:32]      = wdata_q;
    txap_wrow                     = txap_rdata[bank_q];
    txap_wrow[32*word_q[6:0]+:32] = wdata_q;
    hdr_wrow                      = hdr_rdata[bank_q];
    hdr_wrow[32*word_q[3:0]+:32]  = wdata_q;
  end

  // Word reads are padded to a power of two so that an index past NCH reads zero.
  logic [(1 << WordIdxW)-1:0][AxiDw-1:0] knot_words;
  logic [         MaxNch-1:0][AxiDw-1:0] txap_words;

  assign knot_words = ((1 << WordIdxW) * AxiDw)'(knot_rdata[bank_q]);
  assign txap_words = (MaxNch * AxiDw)'(txap_rdata[bank_q]);

  always_comb begin
    rdata_d = rdata_q;
    if (state_q == LmIdle && acc_valid_i) begin
      rdata_d = '0;
    end else if (state_q == LmData && !write_q) begin
      case (kind_q)
        MemKnot: rdata_d = knot_words[word_q];
        MemTxap: rdata_d = txap_words[word_q[6:0]];
        MemHdr:  rdata_d = hdr_rdata[bank_q][32*word_q[3:0]+:32];
        default: rdata_d = AxiDw'(seq_rdata[bank_q]);
      endcase
    end
  end

  // ENGINE READ DATA
  assign seq_rd_data_o  = seq_rdata[seq_sel_q];
  assign hdr_rd_data_o  = hdr_rdata[hdr_sel_q];
  assign txap_rd_data_o = txap_rdata[txap_sel_q];
  assign knot_rd_data_o = knot_rdata[knot_sel_q];

  // ASSERTIONS
  `NPA_ASSERT_INIT(nlaw_param_a, NLAW >= 32 && NLAW <= 256 && (NLAW & (NLAW - 1)) == 0)
  `NPA_ASSERT_INIT(nch_param_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT(seq_owned_a, seq_rd_valid_i |-> sweep_i.seq_len != '0)
  `NPA_ASSERT(hdr_owned_a, hdr_rd_valid_i |-> law_owned[hdr_law[BankBit]])
  `NPA_ASSERT(txap_owned_a, txap_rd_valid_i |-> law_owned[txap_law[BankBit]])
  `NPA_ASSERT(
      axi_not_owned_a,
      axi_ce && state_q != LmIdle |-> (kind_q == MemSeq ? !seq_owned[bank_q] : !law_owned[bank_q]))
  `NPA_ASSERT(config_stable_a, state_q != LmIdle |=> $stable(sweep_i))
  `NPA_ASSERT(no_start_when_busy_a, acc_valid_i |-> state_q == LmIdle)
  `NPA_ASSERT_KNOWN(done_known_a, acc_done_o)
  `NPA_COVER(knot_write_c, ram_write && kind_q == MemKnot)
  `NPA_COVER(settle_wait_c, state_q == LmWait && settle_q != '0)
  `NPA_COVER(in_use_refused_c, state_q == LmIdle && acc_valid_i && dec_mapped && dec_in_use)

endmodule
