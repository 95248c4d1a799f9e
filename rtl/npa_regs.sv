// Register file with address decode, control registers, sweep swap and law memory.
`include "npa_assert.svh"

module npa_regs
  import npa_pkg::*;
  import npa_regs_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned DLY_DEPTH      = 1024,
    parameter int unsigned NLAW           = 256,

    localparam int unsigned NumHil = hil_coefs(CLK_PER_SAMPLE)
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

    // SETTINGS AND CONTROL
    output settings_t                             settings_o,
    output sweep_cfg_t                            sweep_o,
    output logic       [  FirHalf-1:0][CoefW-1:0] fir_a_o,
    output logic       [  FirHalf-1:0][CoefW-1:0] fir_b_o,
    output logic       [   NumHil-1:0][CoefW-1:0] hilbert_o,
    output tcg_point_t [TcgPoints-1:0]            tcg_o,
    output logic       [      NCH-1:0][     15:0] gain_trim_o,
    output logic                                  trig_ext_en_o,
    output logic                                  single_sweep_o,
    output logic                                  trig_out_en_o,
    output logic       [         31:0]            prf_period_o,
    output logic       [         31:0]            wdog_cycles_o,
    output logic                                  cmd_arm_o,
    output logic                                  cmd_disarm_o,
    output logic                                  cmd_abort_o,
    output logic                                  cfg_hold_o,
    input  logic                                  seq_boundary_i,
    input  logic                                  pipe_idle_i,

    // LAW MEMORY AND SEQUENCE TABLE READS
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
    output logic       [     NCH-1:0][63:0] knot_rd_data_o,

    // STATUS AND EVENTS
    input  seq_state_e           seq_state_i,
    input  logic                 seq_armed_i,
    input  logic       [   15:0] seq_pos_i,
    input  logic                 ev_overrun_i,
    input  logic                 ev_shot_i,
    input  logic                 ev_skip_bank_i,
    input  logic                 ev_skip_split_i,
    input  logic                 ev_arm_refused_i,
    input  logic                 ev_wdog_i,
    input  logic                 ev_abort_end_i,
    input  logic                 ev_strobe_err_i,
    input  logic       [NCH-1:0] ovr_ch_i,
    input  logic                 ev_clamp_i,
    input  logic                 ev_tx_cut_i,
    input  logic                 ev_trunc_i,
    input  logic                 ev_lost_i,
    input  logic                 ev_gate_drop_i,
    input  logic                 ev_sweep_end_i,
    output logic                 irq_o
);

  localparam int unsigned RollR = roll(CLK_PER_SAMPLE);
  localparam logic [8:0] SeqLenMax = 9'(NLAW);

  localparam logic [31:0] Param0 = {11'd0, 5'(ADC_W), 4'(NBEAM), 4'(CLK_PER_SAMPLE), 8'(NCH)};
  localparam logic [31:0] Param1 = {7'd0, 9'(NLAW), 16'(DLY_DEPTH)};
  localparam logic [31:0] Param2 = {18'd0, 6'(NumHil), 8'(RollR)};

  // AXI FRONT END
  logic               req_valid;
  logic               req_write;
  logic [  AxiAw-1:0] req_addr;
  logic [  AxiDw-1:0] req_wdata;
  logic [AxiDw/8-1:0] req_wstrb;
  logic               resp_valid;
  logic               resp_err;
  logic [  AxiDw-1:0] resp_rdata;

  npa_regs_axi u_axi (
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
      .resp_valid_i    (resp_valid),
      .resp_err_i      (resp_err),
      .resp_rdata_i    (resp_rdata)
  );

  // ADDRESS DECODE
  reg_sel_e               sel;
  logic     [RegIdxW-1:0] idx;
  logic     [  AxiAw-3:0] word_addr;

  assign word_addr = req_addr[AxiAw-1:2];

  always_comb begin
    sel = SelNone;
    idx = '0;
    if (req_addr[AxiAw-1] || req_addr[AxiAw-2:11] == 'h4) begin
      sel = SelMem;
    end else if (req_addr[AxiAw-2:7] == 'h20) begin
      sel = SelFirA;
      idx = RegIdxW'(req_addr[6:2]);
    end else if (req_addr[AxiAw-2:7] == 'h21) begin
      sel = SelFirB;
      idx = RegIdxW'(req_addr[6:2]);
    end else if (req_addr[AxiAw-2:7] == 'h22) begin
      idx = RegIdxW'(req_addr[6:2]);
      sel = 32'(idx) < NumHil ? SelHilbert : SelNone;
    end else if (req_addr[AxiAw-2:7] == 'h24) begin
      sel = req_addr[2] ? SelTcgSlope : SelTcgPos;
      idx = RegIdxW'(req_addr[6:3]);
    end else if (req_addr[AxiAw-2:9] == 'hA) begin
      idx = req_addr[8:2];
      sel = 32'(idx) < NCH ? SelGainTrim : SelNone;
    end else if (req_addr[AxiAw-2:6] == '0 && req_addr[5:4] == 2'b11) begin
      sel = SelOvrCh;
      idx = RegIdxW'(req_addr[3:2]);
    end else if (word_addr >= RegCntOverrun[AxiAw-1:2] && word_addr <= RegCntSkipped[AxiAw-1:2])
    begin
      sel = SelCnt;
      idx = RegIdxW'(req_addr[4:2]);
    end else begin
      case (word_addr)
        RegId[AxiAw-1:2]:          sel = SelId;
        RegParam0[AxiAw-1:2]:      sel = SelParam0;
        RegParam1[AxiAw-1:2]:      sel = SelParam1;
        RegParam2[AxiAw-1:2]:      sel = SelParam2;
        RegCtrl[AxiAw-1:2]:        sel = SelCtrl;
        RegCmd[AxiAw-1:2]:         sel = SelCmd;
        RegStatus[AxiAw-1:2]:      sel = SelStatus;
        RegErr[AxiAw-1:2]:         sel = SelErr;
        RegIrqStatus[AxiAw-1:2]:   sel = SelIrqStatus;
        RegIrqEnable[AxiAw-1:2]:   sel = SelIrqEnable;
        RegPrfPeriod[AxiAw-1:2]:   sel = SelPrf;
        RegWdog[AxiAw-1:2]:        sel = SelWdog;
        RegSweepNext[AxiAw-1:2]:   sel = SelSweepNext;
        RegSweepActive[AxiAw-1:2]: sel = SelSweepActive;
        RegStartDelay[AxiAw-1:2]:  sel = SelStartDelay;
        RegRecLen[AxiAw-1:2]:      sel = SelRecLen;
        RegDecim[AxiAw-1:2]:       sel = SelDecim;
        RegMode[AxiAw-1:2]:        sel = SelMode;
        RegDcShift[AxiAw-1:2]:     sel = SelDcShift;
        RegNormShift[AxiAw-1:2]:   sel = SelNormShift;
        RegPulseWidth[AxiAw-1:2]:  sel = SelPulseWidth;
        RegFitSpan[AxiAw-1:2]:     sel = SelFitSpan;
        default:                   sel = SelNone;
      endcase
    end
  end

  // WRITE DATA
  logic [AxiDw-1:0] byte_mask;
  logic             reg_write;
  logic             reg_read;

  for (genvar b = 0; b < AxiDw / 8; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{req_wstrb[b]}};
  end

  assign reg_write = req_valid && req_write && sel != SelMem && sel != SelNone;
  assign reg_read  = req_valid && !req_write && sel != SelMem && sel != SelNone;

  function automatic logic [AxiDw-1:0] merge(
      input logic [AxiDw-1:0] old, input logic [AxiDw-1:0] data, input logic [AxiDw-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // CONTROL REGISTERS
  logic       [        2:0] ctrl_q;
  logic       [       31:0] prf_q;
  logic       [       31:0] wdog_q;
  sweep_cfg_t               sweep_next_q;
  sweep_cfg_t               sweep_active_q;
  logic       [IrqBits-1:0] irq_enable_q;
  logic       [  AxiDw-1:0] ctrl_word;
  logic       [  AxiDw-1:0] sweep_next_word;
  logic       [  AxiDw-1:0] sweep_active_word;
  logic       [  AxiDw-1:0] sweep_merged;
  logic       [        8:0] seq_len_written;
  logic       [  AxiDw-1:0] ctrl_merged;
  logic       [  AxiDw-1:0] irq_enable_merged;
  logic       [IrqBits-1:0] irq_enable_d;

  assign ctrl_word = AxiDw'(ctrl_q);
  assign sweep_next_word = {
    7'd0, sweep_next_q.seq_len, 13'd0, sweep_next_q.banks, sweep_next_q.table_sel
  };
  assign sweep_active_word = {
    7'd0, sweep_active_q.seq_len, 13'd0, sweep_active_q.banks, sweep_active_q.table_sel
  };
  assign sweep_merged = merge(sweep_next_word, req_wdata, byte_mask);
  assign ctrl_merged = merge(ctrl_word, req_wdata, byte_mask);
  assign irq_enable_merged = merge(AxiDw'(irq_enable_q), req_wdata, byte_mask);
  assign irq_enable_d = (reg_write && sel == SelIrqEnable) ? irq_enable_merged[IrqBits-1:0] :
      irq_enable_q;
  assign seq_len_written = sweep_merged[24:16] > SeqLenMax ? SeqLenMax : sweep_merged[24:16];

  logic unused_merged;
  assign unused_merged = ^{sweep_merged[31:25], sweep_merged[15:3], ctrl_merged[31:3],
                           irq_enable_merged[31:8]};

  // SWAP AND COMMIT
  logic swap_pending_q;
  logic commit_pending_q;
  logic cmd_write;
  logic swap_apply;
  logic commit_apply;
  logic mem_busy;

  assign cmd_write    = reg_write && sel == SelCmd && req_wstrb[0];
  assign swap_apply   = swap_pending_q && seq_boundary_i && !mem_busy;
  assign commit_apply = commit_pending_q && seq_boundary_i && pipe_idle_i;
  assign cfg_hold_o   = (swap_pending_q || commit_pending_q) && seq_boundary_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q           <= '0;
      prf_q            <= '0;
      wdog_q           <= 32'd4096;
      sweep_next_q     <= '0;
      sweep_active_q   <= '0;
      irq_enable_q     <= '0;
      swap_pending_q   <= 1'b0;
      commit_pending_q <= 1'b0;
      cmd_arm_o        <= 1'b0;
      cmd_disarm_o     <= 1'b0;
      cmd_abort_o      <= 1'b0;
    end else begin
      if (reg_write) begin
        case (sel)
          SelCtrl: ctrl_q <= ctrl_merged[2:0];
          SelPrf:  prf_q <= merge(prf_q, req_wdata, byte_mask);
          SelWdog: wdog_q <= merge(wdog_q, req_wdata, byte_mask);
          SelSweepNext: begin
            sweep_next_q.table_sel <= sweep_merged[0];
            sweep_next_q.banks     <= sweep_merged[2:1];
            sweep_next_q.seq_len   <= seq_len_written;
          end
          default: ;
        endcase
      end

      cmd_arm_o    <= cmd_write && req_wdata[0] && !req_wdata[1] && !req_wdata[2];
      cmd_disarm_o <= cmd_write && req_wdata[1];
      cmd_abort_o  <= cmd_write && req_wdata[2];

      irq_enable_q <= irq_enable_d;
      if (swap_apply) begin
        sweep_active_q <= sweep_next_q;
      end
      swap_pending_q   <= (swap_pending_q && !swap_apply) || (cmd_write && req_wdata[3]);
      commit_pending_q <= (commit_pending_q && !commit_apply) || (cmd_write && req_wdata[4]);
    end
  end

  assign trig_ext_en_o  = ctrl_q[0];
  assign single_sweep_o = ctrl_q[1];
  assign trig_out_en_o  = ctrl_q[2];
  assign prf_period_o   = prf_q;
  assign wdog_cycles_o  = wdog_q;
  assign sweep_o        = sweep_active_q;

  // SHADOWED SETTINGS
  logic [AxiDw-1:0] setting_rdata;
  logic             start_clamp;

  npa_regs_shadow #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_shadow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (reg_write),
      .sel_i        (sel),
      .idx_i        (idx),
      .wdata_i      (req_wdata),
      .byte_mask_i  (byte_mask),
      .rdata_o      (setting_rdata),
      .start_clamp_o(start_clamp),
      .commit_i     (commit_apply),
      .settings_o   (settings_o),
      .fir_a_o      (fir_a_o),
      .fir_b_o      (fir_b_o),
      .hilbert_o    (hilbert_o),
      .tcg_o        (tcg_o),
      .gain_trim_o  (gain_trim_o)
  );

  // ERRORS, INTERRUPTS AND COUNTERS
  logic [AxiDw-1:0] event_rdata;

  npa_regs_events #(
      .NCH(NCH)
  ) u_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (reg_write),
      .sel_i           (sel),
      .idx_i           (idx),
      .wdata_i         (req_wdata),
      .byte_mask_i     (byte_mask),
      .irq_enable_d_i  (irq_enable_d),
      .rdata_o         (event_rdata),
      .swap_i          (swap_apply),
      .commit_i        (commit_apply),
      .start_clamp_i   (start_clamp),
      .ev_overrun_i    (ev_overrun_i),
      .ev_shot_i       (ev_shot_i),
      .ev_skip_bank_i  (ev_skip_bank_i),
      .ev_skip_split_i (ev_skip_split_i),
      .ev_arm_refused_i(ev_arm_refused_i),
      .ev_wdog_i       (ev_wdog_i),
      .ev_abort_end_i  (ev_abort_end_i),
      .ev_strobe_err_i (ev_strobe_err_i),
      .ovr_ch_i        (ovr_ch_i),
      .ev_clamp_i      (ev_clamp_i),
      .ev_tx_cut_i     (ev_tx_cut_i),
      .ev_trunc_i      (ev_trunc_i),
      .ev_lost_i       (ev_lost_i),
      .ev_gate_drop_i  (ev_gate_drop_i),
      .ev_sweep_end_i  (ev_sweep_end_i),
      .irq_o           (irq_o)
  );

  // READ DATA
  logic [AxiDw-1:0] reg_rdata;

  always_comb begin
    case (sel)
      SelId:                                  reg_rdata = IdValue;
      SelParam0:                              reg_rdata = Param0;
      SelParam1:                              reg_rdata = Param1;
      SelParam2:                              reg_rdata = Param2;
      SelCtrl:                                reg_rdata = ctrl_word;
      SelStatus: begin
        reg_rdata = {
          seq_pos_i, 9'd0, pipe_idle_i, commit_pending_q, swap_pending_q, seq_state_i, seq_armed_i
        };
      end
      SelErr, SelIrqStatus, SelOvrCh, SelCnt: reg_rdata = event_rdata;
      SelIrqEnable:                           reg_rdata = AxiDw'(irq_enable_q);
      SelPrf:                                 reg_rdata = prf_q;
      SelWdog:                                reg_rdata = wdog_q;
      SelSweepNext:                           reg_rdata = sweep_next_word;
      SelSweepActive:                         reg_rdata = sweep_active_word;
      default:                                reg_rdata = is_setting(sel) ? setting_rdata : '0;
    endcase
  end

  // LAW MEMORY AND SEQUENCE TABLES
  logic             mem_start_q;
  logic             mem_done;
  logic             mem_err;
  logic [AxiDw-1:0] mem_rdata;
  logic             reg_resp_q;
  logic             reg_err_q;
  logic [AxiDw-1:0] reg_rdata_q;

  npa_lawmem #(
      .NCH (NCH),
      .NLAW(NLAW)
  ) u_lawmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_i        (sweep_active_q),
      .swap_i         (swap_apply),
      .acc_valid_i    (mem_start_q),
      .acc_write_i    (req_write),
      .acc_addr_i     (req_addr),
      .acc_wdata_i    (req_wdata),
      .acc_wstrb_i    (req_wstrb),
      .acc_done_o     (mem_done),
      .acc_err_o      (mem_err),
      .acc_rdata_o    (mem_rdata),
      .busy_o         (mem_busy),
      .seq_rd_valid_i (seq_rd_valid_i),
      .seq_rd_addr_i  (seq_rd_addr_i),
      .seq_rd_data_o  (seq_rd_data_o),
      .hdr_rd_valid_i (hdr_rd_valid_i),
      .hdr_rd_law_i   (hdr_rd_law_i),
      .hdr_rd_data_o  (hdr_rd_data_o),
      .txap_rd_valid_i(txap_rd_valid_i),
      .txap_rd_law_i  (txap_rd_law_i),
      .txap_rd_data_o (txap_rd_data_o),
      .knot_rd_valid_i(knot_rd_valid_i),
      .knot_rd_law_i  (knot_rd_law_i),
      .knot_rd_idx_i  (knot_rd_idx_i),
      .knot_rd_data_o (knot_rd_data_o)
  );

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_start_q <= 1'b0;
      reg_resp_q  <= 1'b0;
      reg_err_q   <= 1'b0;
      reg_rdata_q <= '0;
    end else begin
      mem_start_q <= req_valid && sel == SelMem;
      reg_resp_q  <= req_valid && sel != SelMem;
      reg_err_q   <= sel == SelNone;
      reg_rdata_q <= reg_read ? reg_rdata : '0;
    end
  end

  assign resp_valid = reg_resp_q || mem_done;
  assign resp_err   = reg_resp_q ? reg_err_q : mem_err;
  assign resp_rdata = reg_resp_q ? reg_rdata_q : mem_rdata;

  // ASSERTIONS
  `NPA_ASSERT_INIT(nch_param_a, NCH >= 16 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(nlaw_param_a, NLAW >= 32 && NLAW <= 256)
  `NPA_ASSERT_INIT(roll_field_a, RollR < 256 && NumHil < 64)
  `NPA_ASSERT(one_response_a, !(reg_resp_q && mem_done))
  `NPA_ASSERT(no_swap_in_access_a, swap_apply |-> !mem_busy)
  `NPA_ASSERT(seq_len_range_a, 32'(sweep_next_q.seq_len) <= NLAW)
  `NPA_ASSERT(hold_at_boundary_a, cfg_hold_o |-> seq_boundary_i)
  `NPA_ASSERT_KNOWN(irq_known_a, irq_o)
  `NPA_ASSERT_KNOWN(cmd_known_a, {cmd_arm_o, cmd_disarm_o, cmd_abort_o, cfg_hold_o})
  `NPA_COVER(swap_c, swap_apply)
  `NPA_COVER(commit_c, commit_apply)
  `NPA_COVER(swap_waits_access_c, swap_pending_q && seq_boundary_i && mem_busy)

endmodule
