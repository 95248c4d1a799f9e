// Firmware ports of the law memory, the sequence tables and the waveform memories.
`include "npa_assert.svh"

module npa_txc_regs_mem
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH        = 64,
    parameter int unsigned DAC_W      = 12,
    parameter int unsigned WAVE_DEPTH = 1024,
    parameter int unsigned NLAW       = 256,

    localparam int unsigned LawW     = $clog2(NLAW),
    localparam int unsigned EntryW   = $clog2(2 * NLAW),
    localparam int unsigned LawRowW  = $clog2(NLAW / 2 * (NCH / 4)),
    localparam int unsigned WaveRowW = $clog2(WAVE_DEPTH / 4),
    localparam int unsigned ElemW    = $clog2(NCH),
    localparam int unsigned RowBits  = 4 * DAC_W,
    localparam int unsigned TabW     = LawW + TxcWaveIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUEST
    input  logic               req_valid_i,
    input  logic               req_write_i,
    input  logic [  AxiAw-3:0] req_word_i,
    input  logic [  AxiDw-1:0] req_wdata_i,
    input  logic [AxiDw/8-1:0] req_wstrb_i,
    output logic               hit_o,
    output logic               resp_err_o,
    output logic [  AxiDw-1:0] resp_rdata_o,

    // BLOCK STATE
    input logic       running_i,   // armed or busy
    input logic [1:0] banks_i,     // of the active sweep configuration
    input logic       table_i,
    input logic       chan_busy_i, // any element busy in the previous cycle

    output logic ev_wave_err_o,

    // LAW MEMORY
    output logic                         law_req_o,
    output logic                         law_we_o,
    output logic                         law_bank_o,
    output logic           [LawRowW-1:0] law_addr_o,
    output txc_law_entry_t [        3:0] law_wdata_o,
    input  logic                         law_gnt_i,
    input  logic                         law_rvalid_i,
    input  txc_law_entry_t [        3:0] law_rdata_i,

    // SEQUENCE TABLES
    input  logic              tab_re_i,
    input  logic [EntryW-1:0] tab_addr_i,
    output logic [  TabW-1:0] tab_rdata_o,

    // WAVEFORM MEMORIES
    output logic                wave_req_o,
    output logic                wave_we_o,
    output logic                wave_bcast_o,
    output logic [   ElemW-1:0] wave_elem_o,
    output logic [WaveRowW-1:0] wave_row_o,
    output logic [ RowBits-1:0] wave_wdata_o,
    input  logic [ RowBits-1:0] wave_rdata_i
);

  localparam int unsigned WordW = WaveRowW + 1;
  localparam int unsigned LawGroups = NCH / 4;

  // DECODE
  localparam logic [AxiAw-1:0] AddrLawAddr = TxcRegLawAddr;
  localparam logic [AxiAw-1:0] AddrLawData = TxcRegLawData;
  localparam logic [AxiAw-1:0] AddrSeqAddr = TxcRegSeqAddr;
  localparam logic [AxiAw-1:0] AddrSeqData = TxcRegSeqData;
  localparam logic [AxiAw-1:0] AddrWaveAddr = TxcRegWaveAddr;
  localparam logic [AxiAw-1:0] AddrWaveData = TxcRegWaveData;

  logic write_ok_strobe;
  logic sel_law_addr;
  logic sel_law_data;
  logic sel_seq_addr;
  logic sel_seq_data;
  logic sel_wave_addr;
  logic sel_wave_data;

  assign sel_law_addr = req_word_i == AddrLawAddr[AxiAw-1:2];
  assign sel_law_data = req_word_i == AddrLawData[AxiAw-1:2];
  assign sel_seq_addr = req_word_i == AddrSeqAddr[AxiAw-1:2];
  assign sel_seq_data = req_word_i == AddrSeqData[AxiAw-1:2];
  assign sel_wave_addr = req_word_i == AddrWaveAddr[AxiAw-1:2];
  assign sel_wave_data = req_word_i == AddrWaveData[AxiAw-1:2];
  assign hit_o = sel_law_addr || sel_law_data || sel_seq_addr || sel_seq_data || sel_wave_addr ||
      sel_wave_data;
  assign write_ok_strobe = req_wstrb_i == '1;

  // Address fields use the two low byte lanes only
  logic [15:0] wmask;
  logic        unused_wmask;

  assign wmask = {{8{req_wstrb_i[1]}}, {8{req_wstrb_i[0]}}};
  assign unused_wmask = ^wmask;

  // LAW PORT
  logic           [  ElemW-1:0] law_elem_q;
  logic           [   LawW-1:0] law_index_q;
  logic                         law_elem_bad;
  logic                         law_bank;
  logic                         law_in_use;
  logic                         law_err;
  logic                         law_access;
  logic                         law_row_write;
  logic           [  AxiDw-1:0] law_addr_word;
  txc_law_entry_t [        2:0] law_stage_q;
  txc_law_entry_t [        3:0] law_row;
  txc_law_entry_t [        3:0] law_copy_q;
  txc_law_entry_t [        3:0] law_view;
  logic                         law_rd_pend_q;
  logic           [        6:0] law_elem_field_q;
  logic           [        1:0] law_slot;
  logic           [LawRowW-1:0] law_row_addr;

  assign law_elem_bad = 32'(law_elem_field_q) >= NCH;
  assign law_bank = law_index_q[LawW-1];
  assign law_in_use = running_i && banks_i[law_bank];
  assign law_err = law_elem_bad || law_in_use || (req_write_i && !write_ok_strobe);
  assign law_access = req_valid_i && sel_law_data && !law_err;
  assign law_slot = law_elem_q[1:0];
  assign law_row_write = law_access && req_write_i && law_slot == 2'd3;
  assign law_row_addr = LawRowW'(law_index_q[LawW-2:0]) * LawRowW'(LawGroups) +
      LawRowW'(law_elem_q[ElemW-1:2]);
  assign law_addr_word = {16'd0, 8'(law_index_q), 1'b0, law_elem_field_q};

  always_comb begin
    law_row = {txc_law_entry_t'(req_wdata_i[30:0]), law_stage_q[2], law_stage_q[1], law_stage_q[0]};
  end

  // The write goes out in the cycle it is served. Its bank is not in use, so the fetch never
  // holds it off. A refresh read waits for its grant.
  assign law_req_o = law_row_write || law_rd_pend_q;
  assign law_we_o = law_row_write;
  assign law_bank_o = law_bank;
  assign law_addr_o = law_row_addr;
  assign law_wdata_o = law_row;
  assign law_view = law_rvalid_i ? law_rdata_i : law_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      law_elem_field_q <= '0;
      law_index_q      <= '0;
      law_stage_q      <= '0;
      law_rd_pend_q    <= 1'b0;
      law_copy_q       <= '0;
    end else begin
      if (law_rvalid_i) begin
        law_copy_q <= law_rdata_i;
      end

      if (!law_we_o && law_rd_pend_q && law_gnt_i) begin
        law_rd_pend_q <= 1'b0;
      end

      if (req_valid_i && req_write_i && sel_law_addr) begin
        law_elem_field_q <= (law_elem_field_q & ~wmask[6:0]) | (req_wdata_i[6:0] & wmask[6:0]);
        law_index_q <= (law_index_q & ~wmask[8+:LawW]) | (req_wdata_i[8+:LawW] & wmask[8+:LawW]);
        law_rd_pend_q <= 1'b1;
      end else if (law_access) begin
        if (req_write_i && law_slot != 2'd3) begin
          law_stage_q[law_slot] <= txc_law_entry_t'(req_wdata_i[30:0]);
        end
        if (32'(law_elem_q) == NCH - 1) begin
          law_elem_field_q <= '0;
          law_index_q      <= law_index_q + LawW'(1);
        end else begin
          law_elem_field_q <= law_elem_field_q + 7'd1;
        end
        law_rd_pend_q <= 1'b1;
      end
    end
  end

  assign law_elem_q = ElemW'(law_elem_field_q);

  // SEQUENCE TABLES
  logic [EntryW-1:0] seq_entry_q;
  logic              seq_table_q;
  logic              seq_err;
  logic              seq_access;
  logic              seq_rd_pend_q;
  logic              seq_rd_go;
  logic              seq_rd_table_q;
  logic              seq_rd_valid_q;
  logic [  TabW-1:0] seq_copy_q;
  logic [  TabW-1:0] seq_view;
  logic              tab_re_table_q;
  logic [  TabW-1:0] table_rdata    [2];

  assign seq_err = (running_i && seq_table_q == table_i) || (req_write_i && !write_ok_strobe);
  assign seq_access = req_valid_i && sel_seq_data && !seq_err;
  assign seq_rd_go = seq_rd_pend_q && !(tab_re_i && seq_table_q == table_i);
  assign seq_view = seq_rd_valid_q ? table_rdata[seq_rd_table_q] : seq_copy_q;

  for (genvar index = 0; index < 2; index++) begin : g_table
    logic              re;
    logic [EntryW-1:0] raddr;
    logic              seq_side;

    assign seq_side = tab_re_i && table_i == 1'(index);
    assign re = seq_side || (seq_rd_go && seq_table_q == 1'(index));
    assign raddr = seq_side ? tab_addr_i : seq_entry_q;

    npa_ram_1r1w #(
        .WIDTH(TabW),
        .DEPTH(2 * NLAW)
    ) u_table (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (seq_access && req_write_i && seq_table_q == 1'(index)),
        .waddr_i(seq_entry_q),
        .wdata_i({req_wdata_i[8+:TxcWaveIdxW], req_wdata_i[LawW-1:0]}),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(table_rdata[index])
    );
  end

  assign tab_rdata_o = table_rdata[tab_re_table_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_entry_q    <= '0;
      seq_table_q    <= 1'b0;
      seq_rd_pend_q  <= 1'b0;
      seq_rd_table_q <= 1'b0;
      seq_rd_valid_q <= 1'b0;
      seq_copy_q     <= '0;
      tab_re_table_q <= 1'b0;
    end else begin
      seq_rd_valid_q <= seq_rd_go;
      if (seq_rd_go) begin
        seq_rd_table_q <= seq_table_q;
      end
      if (seq_rd_valid_q) begin
        seq_copy_q <= table_rdata[seq_rd_table_q];
      end
      if (tab_re_i) begin
        tab_re_table_q <= table_i;
      end

      if (seq_rd_go) begin
        seq_rd_pend_q <= 1'b0;
      end
      if (req_valid_i && req_write_i && sel_seq_addr) begin
        seq_entry_q <= (seq_entry_q & ~wmask[EntryW-1:0]) | (req_wdata_i[EntryW-1:0] &
            wmask[EntryW-1:0]);
        if (req_wstrb_i[2]) begin
          seq_table_q <= req_wdata_i[TxcSeqAddrTableBit];
        end
        seq_rd_pend_q <= 1'b1;
      end else if (seq_access) begin
        seq_entry_q   <= seq_entry_q + EntryW'(1);
        seq_rd_pend_q <= 1'b1;
      end
    end
  end

  // WAVEFORM PORT
  // The elements accept the port only while idle, so a row write or a refresh waits for every
  // element's busy to have dropped.
  logic [   WordW-1:0] wave_word_q;
  logic [         6:0] wave_elem_field_q;
  logic                wave_bcast_q;
  logic                wave_elem_bad;
  logic                wave_err;
  logic                wave_refused;
  logic                wave_access;
  logic                wave_row_write;
  logic [ 2*DAC_W-1:0] wave_stage_q;
  logic [ 2*DAC_W-1:0] wave_pair;
  logic [ RowBits-1:0] wave_row;
  logic [ RowBits-1:0] wave_row_q;
  logic                wave_wr_pend_q;
  logic                wave_rd_pend_q;
  logic                wave_rd_go;
  logic [         1:0] wave_rd_pipe_q;
  logic [ RowBits-1:0] wave_copy_q;
  logic [ RowBits-1:0] wave_view;
  logic                wave_port_free;
  logic                running_q;
  logic [WaveRowW-1:0] wave_wr_row_q;

  assign wave_elem_bad = !wave_bcast_q && 32'(wave_elem_field_q) >= NCH;
  assign wave_refused = running_i;
  assign wave_err = wave_refused || wave_elem_bad || (req_write_i && !write_ok_strobe) ||
      (!req_write_i && wave_bcast_q);
  assign wave_access = req_valid_i && sel_wave_data && !wave_err;
  assign wave_row_write = wave_access && req_write_i && wave_word_q[0];
  assign wave_port_free = !running_i && !chan_busy_i;
  assign ev_wave_err_o = req_valid_i && sel_wave_data && wave_refused;
  assign wave_pair = {req_wdata_i[16+:DAC_W], req_wdata_i[0+:DAC_W]};
  assign wave_row = {wave_pair, wave_stage_q};
  assign wave_rd_go = wave_rd_pend_q && wave_port_free && !wave_wr_pend_q && !wave_row_write &&
      !wave_elem_bad && !wave_bcast_q;

  assign wave_req_o = (wave_row_write && wave_port_free) || wave_wr_pend_q || wave_rd_go;
  assign wave_we_o = (wave_row_write && wave_port_free) || wave_wr_pend_q;
  assign wave_bcast_o = wave_bcast_q;
  assign wave_elem_o = ElemW'(wave_elem_field_q);
  assign wave_row_o = wave_wr_pend_q ? wave_wr_row_q : wave_word_q[WordW-1:1];
  assign wave_wdata_o = wave_wr_pend_q ? wave_row_q : wave_row;
  assign wave_view = wave_rd_pipe_q[1] ? wave_rdata_i : wave_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wave_word_q       <= '0;
      wave_elem_field_q <= '0;
      wave_bcast_q      <= 1'b0;
      wave_stage_q      <= '0;
      wave_row_q        <= '0;
      wave_wr_row_q     <= '0;
      wave_wr_pend_q    <= 1'b0;
      wave_rd_pend_q    <= 1'b0;
      wave_rd_pipe_q    <= '0;
      wave_copy_q       <= '0;
      running_q         <= 1'b0;
    end else begin
      running_q      <= running_i;
      wave_rd_pipe_q <= {wave_rd_pipe_q[0], wave_rd_go};
      if (wave_rd_pipe_q[1]) begin
        wave_copy_q <= wave_rdata_i;
      end

      if (wave_wr_pend_q && wave_port_free) begin
        wave_wr_pend_q <= 1'b0;
      end else if (wave_row_write && !wave_port_free) begin
        wave_wr_pend_q <= 1'b1;
        wave_wr_row_q  <= wave_word_q[WordW-1:1];
        wave_row_q     <= wave_row;
      end

      if (wave_rd_go) begin
        wave_rd_pend_q <= 1'b0;
      end
      if (running_q && !running_i) begin
        wave_rd_pend_q <= 1'b1;
      end

      if (req_valid_i && req_write_i && sel_wave_addr) begin
        wave_word_q <= (wave_word_q & ~wmask[WordW-1:0]) | (req_wdata_i[WordW-1:0] &
            wmask[WordW-1:0]);
        if (req_wstrb_i[2]) begin
          wave_elem_field_q <= req_wdata_i[TxcWaveAddrElemLsb+:7];
        end
        if (req_wstrb_i[3]) begin
          wave_bcast_q <= req_wdata_i[TxcWaveAddrBcastBit];
        end
        wave_rd_pend_q <= 1'b1;
      end else if (wave_access) begin
        if (req_write_i && !wave_word_q[0]) begin
          wave_stage_q <= wave_pair;
        end
        wave_word_q    <= wave_word_q + WordW'(1);
        wave_rd_pend_q <= 1'b1;
      end
    end
  end

  // READ DATA
  logic [AxiDw-1:0] wave_read;
  logic [AxiDw-1:0] law_read;
  logic [AxiDw-1:0] seq_read;
  logic [DAC_W-1:0] sample_low;
  logic [DAC_W-1:0] sample_high;

  assign sample_low = wave_view[(wave_word_q[0]?2 : 0)*DAC_W+:DAC_W];
  assign sample_high = wave_view[(wave_word_q[0]?3 : 1)*DAC_W+:DAC_W];
  assign wave_read = {
    {(16 - DAC_W) {sample_high[DAC_W-1]}},
    sample_high,
    {(16 - DAC_W) {sample_low[DAC_W-1]}},
    sample_low
  };
  assign law_read = {1'b0, law_view[law_slot]};
  assign seq_read = {20'd0, seq_view[LawW+:TxcWaveIdxW], 8'(seq_view[LawW-1:0])};

  always_comb begin
    resp_err_o   = 1'b0;
    resp_rdata_o = '0;
    if (sel_law_addr) begin
      resp_rdata_o = law_addr_word;
    end else if (sel_law_data) begin
      resp_err_o   = law_err;
      resp_rdata_o = law_read;
    end else if (sel_seq_addr) begin
      resp_rdata_o = {15'd0, seq_table_q, 16'(seq_entry_q)};
    end else if (sel_seq_data) begin
      resp_err_o   = seq_err;
      resp_rdata_o = seq_read;
    end else if (sel_wave_addr) begin
      resp_rdata_o = {wave_bcast_q, 8'd0, wave_elem_field_q, 5'd0, 11'(wave_word_q)};
    end else if (sel_wave_data) begin
      resp_err_o   = wave_err;
      resp_rdata_o = wave_read;
    end
  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(regs_mem_param_a, NCH % 4 == 0 && NCH <= 128 && DAC_W <= 16)
  `NPA_ASSERT(law_write_not_in_use_a, law_we_o |-> !(running_i && banks_i[law_bank]))
  `NPA_ASSERT(law_write_granted_a, law_we_o |-> law_gnt_i)
  `NPA_ASSERT(wave_port_idle_a, wave_req_o |-> wave_port_free)
  `NPA_ASSERT(wave_write_drains_a, wave_wr_pend_q |-> !req_valid_i)
  `NPA_ASSERT(seq_write_not_in_use_a,
              seq_access && req_write_i |-> !(running_i && seq_table_q == table_i))
  `NPA_ASSERT_KNOWN(law_req_known_a, {law_req_o, wave_req_o})
  `NPA_COVER(wave_write_waits_c, wave_wr_pend_q)

endmodule
