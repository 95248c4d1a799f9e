// Register file of the coded transmit beamformer: control, status, settings and sweep configuration.
`include "npa_assert.svh"

module npa_txc_regs
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned DAC_W          = 12,
    parameter int unsigned WAVE_DEPTH     = 1024,
    parameter int unsigned NWAVE          = 8,
    parameter int unsigned NLAW           = 256,
    parameter int unsigned CLK_PER_SAMPLE = 4,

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

    // AXI4-LITE SLAVE
    input  logic [  AxiAw-1:0] s_axil_awaddr_i,
    input  logic               s_axil_awvalid_i,
    output logic               s_axil_awready_o,
    input  logic [  AxiDw-1:0] s_axil_wdata_i,
    input  logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input  logic               s_axil_wvalid_i,
    output logic               s_axil_wready_o,
    output logic [        1:0] s_axil_bresp_o,
    output logic               s_axil_bvalid_o,
    input  logic               s_axil_bready_i,
    input  logic [  AxiAw-1:0] s_axil_araddr_i,
    input  logic               s_axil_arvalid_i,
    output logic               s_axil_arready_o,
    output logic [  AxiDw-1:0] s_axil_rdata_o,
    output logic [        1:0] s_axil_rresp_o,
    output logic               s_axil_rvalid_o,
    input  logic               s_axil_rready_i,

    // ACTIVE SETTINGS
    output txc_cfg_t                   cfg_o,
    output logic      [          31:0] prf_next_o,   // period active in the next cycle
    output txc_desc_t [     NWAVE-1:0] desc_o,
    output logic      [           1:0] banks_o,
    output logic      [TxcSeqLenW-1:0] seq_len_o,
    output logic                       trig_ext_o,
    output logic                       continuous_o,

    // COMMANDS
    output logic arm_o,
    output logic disarm_o,
    output logic abort_o,
    input  logic boundary_i,

    // EVENTS
    input logic ev_strobe_err_i,
    input logic ev_wdog_i,
    input logic ev_bank_i,
    input logic ev_clip_i,
    input logic ev_arm_refused_i,
    input logic ev_shot_i,
    input logic ev_overrun_i,
    input logic ev_sweep_end_i,
    input logic ev_abort_end_i,

    // STATUS
    input logic                    armed_i,
    input logic                    busy_i,
    input logic                    next_ready_i,
    input logic                    held_i,
    input txc_phase_e              phase_i,
    input logic       [EntryW-1:0] pos_i,

    // LAW MEMORY
    output logic                         law_req_o,
    output logic                         law_we_o,
    output logic                         law_bank_o,
    output logic           [LawRowW-1:0] law_addr_o,
    output txc_law_entry_t [        3:0] law_wdata_o,
    input  logic                         law_gnt_i,
    input  logic                         law_rvalid_i,
    input  txc_law_entry_t [        3:0] law_rdata_i,

    // SEQUENCE TABLE READ
    input  logic              tab_re_i,
    input  logic [EntryW-1:0] tab_addr_i,
    output logic [  TabW-1:0] tab_rdata_o,

    // WAVEFORM MEMORIES
    input  logic                chan_busy_i,
    output logic                wave_req_o,
    output logic                wave_we_o,
    output logic                wave_bcast_o,
    output logic [   ElemW-1:0] wave_elem_o,
    output logic [WaveRowW-1:0] wave_row_o,
    output logic [ RowBits-1:0] wave_wdata_o,
    input  logic [ RowBits-1:0] wave_rdata_i,

    output logic irq_o
);

  localparam int unsigned Counters = 5;
  localparam int unsigned WordAw = AxiAw - 2;
  localparam int unsigned DescIdxW = $clog2(TxcMaxWave);
  localparam int unsigned WaveSelW = $clog2(NWAVE);
  localparam logic [AxiAw-1:0] CounterBase = TxcRegCntShots;

  // READ-ONLY WORDS
  localparam logic [AxiDw-1:0] Param0 = {16'd0, 4'(DAC_W), 4'(CLK_PER_SAMPLE), 8'(NCH)};
  localparam logic [AxiDw-1:0] Param1 = {
    20'd0, 4'($clog2(NLAW)), 4'($clog2(NWAVE)), 4'($clog2(WAVE_DEPTH))
  };
  localparam logic [AxiDw-1:0] Param2 = {
    8'd0, 8'(NCH / 4 + TxcFetchExtra), 8'(TxcTTx), 8'(TxcTSetup)
  };

  localparam txc_sweep_t SweepReset = '{seq_len: TxcSeqLenW'(1), banks: 2'b11, table_sel: 1'b0};
  localparam txc_cfg_t CfgReset = '{
      prf_period: 32'd0,
      align: 1'b1,
      en_lead: '0,
      en_tail: '0,
      wdog: 32'(TxcWdogReset)
  };
  localparam txc_desc_t DescReset = '{start_row: '0, length: TxcLenW'(WAVE_DEPTH)};

  // Byte lanes of a word
  function automatic logic [AxiDw-1:0] byte_mask(input logic [AxiDw/8-1:0] strobe);
    logic [AxiDw-1:0] mask;
    for (int unsigned lane = 0; lane < AxiDw / 8; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [AxiDw-1:0] merge(input logic [AxiDw-1:0] old_value,
                                             input logic [AxiDw-1:0] new_value,
                                             input logic [AxiDw-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // REQUEST
  logic               req_valid;
  logic               req_write;
  logic [  AxiAw-1:0] req_addr;
  logic [  AxiDw-1:0] req_wdata;
  logic [AxiDw/8-1:0] req_wstrb;
  logic               resp_err;
  logic [  AxiDw-1:0] resp_rdata;

  npa_axil_slave #(
      .ADDR_W(AxiAw),
      .DATA_W(AxiDw)
  ) u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .req_valid_o     (req_valid),
      .req_write_o     (req_write),
      .req_addr_o      (req_addr),
      .req_wdata_o     (req_wdata),
      .req_wstrb_o     (req_wstrb),
      .resp_err_i      (resp_err),
      .resp_rdata_i    (resp_rdata)
  );

  // ADDRESS DECODE
  // Address bits 1:0 are ignored.
  logic [  WordAw-1:0] word;
  logic [   AxiAw-1:0] word_addr;
  logic [   AxiDw-1:0] wmask;
  logic                write;
  logic                hit_desc;
  logic [DescIdxW-1:0] desc_index;
  logic                desc_in_range;
  logic [WaveSelW-1:0] desc_slot;
  logic                hit_counter;
  logic [         2:0] counter_index;
  logic                counter_in_range;
  logic                unused_byte_addr;

  assign word = req_addr[AxiAw-1:2];
  assign unused_byte_addr = ^req_addr[1:0];
  assign word_addr = {word, 2'b00};
  assign wmask = byte_mask(req_wstrb);
  assign write = req_valid && req_write;

  assign hit_desc = word_addr[AxiAw-1:6] == TxcTabDesc[AxiAw-1:6];
  assign desc_index = word[DescIdxW-1:0];
  assign desc_in_range = 32'(desc_index) < NWAVE;
  assign desc_slot = desc_index[WaveSelW-1:0];
  assign hit_counter = word_addr[AxiAw-1:5] == CounterBase[AxiAw-1:5];
  assign counter_index = word[2:0];
  assign counter_in_range = 32'(counter_index) < Counters;

  // CONTROL REGISTERS
  logic       [           1:0] ctrl_q;
  logic       [TxcIrqBits-1:0] irq_enable_q;
  txc_sweep_t                  sweep_next_q;
  logic       [     AxiDw-1:0] sweep_next_word;

  assign sweep_next_word = {
    6'd0, sweep_next_q.seq_len, 13'd0, sweep_next_q.banks, sweep_next_q.table_sel
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      irq_enable_q <= '0;
      sweep_next_q <= SweepReset;
    end else if (write) begin
      if (word_addr == TxcRegCtrl) begin
        ctrl_q <= (ctrl_q & ~wmask[1:0]) | (req_wdata[1:0] & wmask[1:0]);
      end
      if (word_addr == TxcRegIrqEnable) begin
        irq_enable_q <= (irq_enable_q & ~wmask[TxcIrqBits-1:0]) |
            (req_wdata[TxcIrqBits-1:0] & wmask[TxcIrqBits-1:0]);
      end
      if (word_addr == TxcRegSweepNext) begin
        if (req_wstrb[0]) begin
          sweep_next_q.table_sel <= req_wdata[TxcSweepTableBit];
          sweep_next_q.banks     <= req_wdata[TxcSweepBanksLsb+:2];
        end
        sweep_next_q.seq_len <= (sweep_next_q.seq_len & ~wmask[TxcSweepLenLsb+:TxcSeqLenW]) |
            (req_wdata[TxcSweepLenLsb+:TxcSeqLenW] & wmask[TxcSweepLenLsb+:TxcSeqLenW]);
      end
    end
  end

  assign trig_ext_o   = ctrl_q[TxcCtrlTrigExt];
  assign continuous_o = ctrl_q[TxcCtrlContinuous];

  // COMMANDS
  // Pulses leave one cycle after the write, so they are acted on in h + 2.
  logic write_cmd;
  logic cmd_arm;
  logic cmd_disarm;
  logic cmd_abort;
  logic cmd_commit;
  logic cmd_swap;
  logic arm_q;
  logic disarm_q;
  logic abort_q;

  assign write_cmd = write && word_addr == TxcRegCmd && req_wstrb[0];
  assign cmd_arm = write_cmd && req_wdata[TxcCmdArm];
  assign cmd_disarm = write_cmd && req_wdata[TxcCmdDisarm];
  assign cmd_abort = write_cmd && req_wdata[TxcCmdAbort];
  assign cmd_commit = write_cmd && req_wdata[TxcCmdCommit];
  assign cmd_swap = write_cmd && req_wdata[TxcCmdSwap];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q    <= 1'b0;
      disarm_q <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      abort_q  <= cmd_abort;
      disarm_q <= cmd_disarm && !cmd_abort;
      arm_q    <= cmd_arm && !cmd_disarm && !cmd_abort;
    end
  end

  assign arm_o    = arm_q;
  assign disarm_o = disarm_q;
  assign abort_o  = abort_q;

  // SHADOWED SETTINGS
  txc_cfg_t              cfg_shadow_q;
  txc_cfg_t              cfg_active_q;
  txc_desc_t [NWAVE-1:0] desc_shadow_q;
  txc_desc_t [NWAVE-1:0] desc_shadow_d;
  txc_desc_t [NWAVE-1:0] desc_active_q;
  logic      [AxiDw-1:0] desc_word     [NWAVE];

  for (genvar index = 0; index < NWAVE; index++) begin : g_desc_word
    assign desc_word[index] = {
      6'd0, desc_shadow_q[index].start_row, 3'd0, desc_shadow_q[index].length
    };
  end

  always_comb begin
    desc_shadow_d = desc_shadow_q;
    if (write && hit_desc && desc_in_range) begin
      desc_shadow_d[desc_slot].length = (desc_shadow_q[desc_slot].length &
          ~wmask[TxcLenW-1:0]) | (req_wdata[TxcLenW-1:0] & wmask[TxcLenW-1:0]);
      desc_shadow_d[desc_slot].start_row = (desc_shadow_q[desc_slot].start_row &
          ~wmask[TxcDescRowLsb+:TxcRowW]) | (req_wdata[TxcDescRowLsb+:TxcRowW] &
          wmask[TxcDescRowLsb+:TxcRowW]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_shadow_q  <= CfgReset;
      desc_shadow_q <= {NWAVE{DescReset}};
    end else begin
      desc_shadow_q <= desc_shadow_d;
      if (write) begin
        if (word_addr == TxcRegPrfPeriod) begin
          cfg_shadow_q.prf_period <= merge(cfg_shadow_q.prf_period, req_wdata, wmask);
        end
        if (word_addr == TxcRegAlign && req_wstrb[0]) begin
          cfg_shadow_q.align <= req_wdata[0];
        end
        if (word_addr == TxcRegEnLead && req_wstrb[0]) begin
          cfg_shadow_q.en_lead <= req_wdata[TxcEnW-1:0];
        end
        if (word_addr == TxcRegEnTail && req_wstrb[0]) begin
          cfg_shadow_q.en_tail <= req_wdata[TxcEnW-1:0];
        end
        if (word_addr == TxcRegWdog) begin
          cfg_shadow_q.wdog <= merge(cfg_shadow_q.wdog, req_wdata, wmask);
        end
      end
    end
  end

  // DESCRIPTOR CHECK
  // Formed on the next shadow value and registered, so it always matches the shadow of the
  // current cycle, even for a commit that applies right after a write.
  logic [NWAVE-1:0] desc_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ok_q <= '1;
    end else begin
      for (int unsigned index = 0; index < NWAVE; index++) begin
        desc_ok_q[index] <= desc_shadow_d[index].length != '0 &&
            32'(desc_shadow_d[index].start_row) * 4 + 32'(desc_shadow_d[index].length) <=
            WAVE_DEPTH;
      end
    end
  end

  // COMMIT AND SWAP
  // Both apply at a sweep boundary, or at once while the block is idle.
  logic apply_now;
  logic commit_pending_q;
  logic swap_pending_q;
  logic commit_apply;
  logic commit_refuse;
  logic swap_apply;
  logic swap_refuse;
  logic swap_ok;
  txc_sweep_t sweep_active_q;

  assign apply_now = boundary_i || (!armed_i && !busy_i);
  assign commit_apply = commit_pending_q && apply_now && &desc_ok_q;
  assign commit_refuse = commit_pending_q && apply_now && !(&desc_ok_q);
  assign swap_ok = sweep_next_q.seq_len != '0 && 32'(sweep_next_q.seq_len) <= 2 * NLAW &&
      sweep_next_q.banks != 2'b00;
  assign swap_apply = swap_pending_q && apply_now && swap_ok;
  assign swap_refuse = swap_pending_q && apply_now && !swap_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      swap_pending_q   <= 1'b0;
      cfg_active_q     <= CfgReset;
      desc_active_q    <= {NWAVE{DescReset}};
      sweep_active_q   <= SweepReset;
    end else begin
      commit_pending_q <= (commit_pending_q && !apply_now) || cmd_commit;
      swap_pending_q   <= (swap_pending_q && !apply_now) || cmd_swap;
      if (commit_apply) begin
        cfg_active_q  <= cfg_shadow_q;
        desc_active_q <= desc_shadow_q;
      end
      if (swap_apply) begin
        sweep_active_q <= sweep_next_q;
      end
    end
  end

  assign cfg_o      = cfg_active_q;
  assign desc_o     = desc_active_q;
  assign banks_o    = sweep_active_q.banks;
  assign seq_len_o  = sweep_active_q.seq_len;
  assign prf_next_o = commit_apply ? cfg_shadow_q.prf_period : cfg_active_q.prf_period;

  // EVENTS
  logic [TxcErrBits-1:0]       err;
  logic [TxcIrqBits-1:0]       irq;
  logic [  Counters-1:0][31:0] count;
  logic [TxcErrBits-1:0]       err_clear;
  logic [TxcIrqBits-1:0]       irq_clear;
  logic [  Counters-1:0]       count_clear;
  logic                        ev_wave_err;

  assign err_clear = (write && word_addr == TxcRegErr) ?
      req_wdata[TxcErrBits-1:0] & wmask[TxcErrBits-1:0] : '0;
  assign irq_clear = (write && word_addr == TxcRegIrqStatus) ?
      req_wdata[TxcIrqBits-1:0] & wmask[TxcIrqBits-1:0] : '0;

  always_comb begin
    count_clear = '0;
    if (write && hit_counter && counter_in_range) begin
      count_clear[counter_index] = 1'b1;
    end
  end

  npa_txc_regs_events u_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ev_strobe_err_i (ev_strobe_err_i),
      .ev_wdog_i       (ev_wdog_i),
      .ev_wave_err_i   (ev_wave_err),
      .ev_bank_i       (ev_bank_i),
      .ev_clip_i       (ev_clip_i),
      .ev_arm_refused_i(ev_arm_refused_i),
      .ev_shot_i       (ev_shot_i),
      .ev_overrun_i    (ev_overrun_i),
      .ev_sweep_end_i  (ev_sweep_end_i),
      .ev_abort_end_i  (ev_abort_end_i),
      .commit_apply_i  (commit_apply),
      .commit_refuse_i (commit_refuse),
      .swap_apply_i    (swap_apply),
      .swap_refuse_i   (swap_refuse),
      .err_clear_i     (err_clear),
      .irq_clear_i     (irq_clear),
      .count_clear_i   (count_clear),
      .err_o           (err),
      .irq_o           (irq),
      .count_o         (count)
  );

  assign irq_o = |(irq & irq_enable_q);

  // MEMORY PORTS
  logic             mem_hit;
  logic             mem_err;
  logic [AxiDw-1:0] mem_rdata;

  npa_txc_regs_mem #(
      .NCH       (NCH),
      .DAC_W     (DAC_W),
      .WAVE_DEPTH(WAVE_DEPTH),
      .NLAW      (NLAW)
  ) u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid),
      .req_write_i  (req_write),
      .req_word_i   (word),
      .req_wdata_i  (req_wdata),
      .req_wstrb_i  (req_wstrb),
      .hit_o        (mem_hit),
      .resp_err_o   (mem_err),
      .resp_rdata_o (mem_rdata),
      .running_i    (armed_i || busy_i),
      .banks_i      (sweep_active_q.banks),
      .table_i      (sweep_active_q.table_sel),
      .chan_busy_i  (chan_busy_i),
      .ev_wave_err_o(ev_wave_err),
      .law_req_o    (law_req_o),
      .law_we_o     (law_we_o),
      .law_bank_o   (law_bank_o),
      .law_addr_o   (law_addr_o),
      .law_wdata_o  (law_wdata_o),
      .law_gnt_i    (law_gnt_i),
      .law_rvalid_i (law_rvalid_i),
      .law_rdata_i  (law_rdata_i),
      .tab_re_i     (tab_re_i),
      .tab_addr_i   (tab_addr_i),
      .tab_rdata_o  (tab_rdata_o),
      .wave_req_o   (wave_req_o),
      .wave_we_o    (wave_we_o),
      .wave_bcast_o (wave_bcast_o),
      .wave_elem_o  (wave_elem_o),
      .wave_row_o   (wave_row_o),
      .wave_wdata_o (wave_wdata_o),
      .wave_rdata_i (wave_rdata_i)
  );

  // READ DATA
  logic [      7:0][AxiDw-1:0] count_word;  // padded to the eight words of the counter region
  logic [AxiDw-1:0]            status_word;

  assign count_word = {{(8 - Counters) {32'd0}}, count};
  logic [AxiDw-1:0] sweep_active_word;

  assign status_word = {
    7'd0,
    9'(pos_i),
    6'd0,
    phase_i,
    2'd0,
    swap_pending_q,
    commit_pending_q,
    held_i,
    next_ready_i,
    busy_i,
    armed_i
  };
  assign sweep_active_word = {
    6'd0, sweep_active_q.seq_len, 13'd0, sweep_active_q.banks, sweep_active_q.table_sel
  };

  always_comb begin
    resp_err   = 1'b0;
    resp_rdata = '0;
    if (mem_hit) begin
      resp_err   = mem_err;
      resp_rdata = mem_rdata;
    end else if (hit_desc) begin
      resp_err   = !desc_in_range;
      resp_rdata = desc_in_range ? desc_word[desc_slot] : '0;
    end else if (hit_counter && counter_in_range) begin
      resp_rdata = count_word[counter_index];
    end else begin
      case (word_addr)
        TxcRegId:          resp_rdata = TxcIdWord;
        TxcRegParam0:      resp_rdata = Param0;
        TxcRegParam1:      resp_rdata = Param1;
        TxcRegParam2:      resp_rdata = Param2;
        TxcRegCtrl:        resp_rdata = 32'(ctrl_q);
        TxcRegCmd:         resp_rdata = '0;
        TxcRegStatus:      resp_rdata = status_word;
        TxcRegErr:         resp_rdata = 32'(err);
        TxcRegIrqStatus:   resp_rdata = 32'(irq);
        TxcRegIrqEnable:   resp_rdata = 32'(irq_enable_q);
        TxcRegSweepNext:   resp_rdata = sweep_next_word;
        TxcRegSweepActive: resp_rdata = sweep_active_word;
        TxcRegPrfPeriod:   resp_rdata = cfg_shadow_q.prf_period;
        TxcRegAlign:       resp_rdata = 32'(cfg_shadow_q.align);
        TxcRegEnLead:      resp_rdata = 32'(cfg_shadow_q.en_lead);
        TxcRegEnTail:      resp_rdata = 32'(cfg_shadow_q.en_tail);
        TxcRegWdog:        resp_rdata = cfg_shadow_q.wdog;
        default:           resp_err = 1'b1;
      endcase
    end
  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(regs_param_a,
                   NWAVE >= 2 && NWAVE <= TxcMaxWave && NLAW >= 32 && NLAW <= 256 && NCH <= 128)
  `NPA_ASSERT(one_command_a, $onehot0({arm_q, disarm_q, abort_q}))
  `NPA_ASSERT(active_desc_valid_a, desc_active_q[0].length != '0)
  `NPA_ASSERT(active_sweep_valid_a, sweep_active_q.seq_len != '0 && sweep_active_q.banks != 2'b00)
  `NPA_ASSERT_KNOWN(irq_known_a, irq_o)
  `NPA_COVER(commit_at_boundary_c, commit_apply && boundary_i && armed_i)
  `NPA_COVER(swap_at_boundary_c, swap_apply && boundary_i && armed_i)

endmodule
