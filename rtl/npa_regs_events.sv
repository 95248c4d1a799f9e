// Sticky errors, overrange bits, interrupt status and event counters.
`include "npa_assert.svh"

module npa_regs_events
  import npa_pkg::*;
  import npa_regs_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  logic                   write_i,         // one register write this cycle
    input  reg_sel_e               sel_i,
    input  logic     [RegIdxW-1:0] idx_i,
    input  logic     [  AxiDw-1:0] wdata_i,
    input  logic     [  AxiDw-1:0] byte_mask_i,
    input  logic     [IrqBits-1:0] irq_enable_d_i,  // enable after this cycle's write
    output logic     [  AxiDw-1:0] rdata_o,

    // EVENTS
    input logic           swap_i,
    input logic           commit_i,
    input logic           start_clamp_i,
    input logic           ev_overrun_i,
    input logic           ev_shot_i,
    input logic           ev_skip_bank_i,
    input logic           ev_skip_split_i,
    input logic           ev_arm_refused_i,
    input logic           ev_wdog_i,
    input logic           ev_abort_end_i,
    input logic           ev_strobe_err_i,
    input logic [NCH-1:0] ovr_ch_i,
    input logic           ev_clamp_i,
    input logic           ev_tx_cut_i,
    input logic           ev_trunc_i,
    input logic           ev_lost_i,
    input logic           ev_gate_drop_i,
    input logic           ev_sweep_end_i,

    output logic irq_o
);

  // ERRORS AND INTERRUPTS
  logic [ErrBits-1:0] err_q;
  logic [ErrBits-1:0] err_d;
  logic [ErrBits-1:0] err_set;
  logic [ErrBits-1:0] err_clear;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_status_d;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic [    NCH-1:0] ovr_q;
  logic [    NCH-1:0] ovr_d;
  logic [    NCH-1:0] ovr_clear;
  logic [ MaxNch-1:0] ovr_clear_all;
  logic [ MaxNch-1:0] ovr_wide;
  logic               irq_q;
  logic [  AxiDw-1:0] clear_bits;

  assign clear_bits = wdata_i & byte_mask_i;

  always_comb begin
    err_set = '0;
    err_set[ErrStrobe] = ev_strobe_err_i;
    err_set[ErrClamp] = ev_clamp_i;
    err_set[ErrTxCut] = ev_tx_cut_i;
    err_set[ErrSkipBank] = ev_skip_bank_i;
    err_set[ErrSkipSplit] = ev_skip_split_i;
    err_set[ErrArmRefused] = ev_arm_refused_i;
    err_set[ErrWdog] = ev_wdog_i;
    err_set[ErrStartClamp] = start_clamp_i;
    err_set[ErrOverrange] = |ovr_ch_i;

    err_clear = (write_i && sel_i == SelErr) ? clear_bits[ErrBits-1:0] : '0;
    irq_clear = (write_i && sel_i == SelIrqStatus) ? clear_bits[IrqBits-1:0] : '0;
    ovr_clear_all = '0;
    if (write_i && sel_i == SelOvrCh) begin
      ovr_clear_all[32*idx_i[1:0]+:32] = clear_bits;
    end
    ovr_clear            = ovr_clear_all[NCH-1:0];

    // A clear and a new set of one bit in the same cycle leave it set.
    err_d                = (err_q & ~err_clear) | err_set;
    ovr_d                = (ovr_q & ~ovr_clear) | ovr_ch_i;

    irq_set              = '0;
    irq_set[IrqSweepEnd] = ev_sweep_end_i;
    irq_set[IrqError]    = |(err_d & ~err_q);
    irq_set[IrqOverrun]  = ev_overrun_i;
    irq_set[IrqTrunc]    = ev_trunc_i;
    irq_set[IrqGateDrop] = ev_gate_drop_i;
    irq_set[IrqSwap]     = swap_i;
    irq_set[IrqCommit]   = commit_i;
    irq_set[IrqAbortEnd] = ev_abort_end_i;
    irq_status_d         = (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      irq_status_q <= '0;
      ovr_q        <= '0;
      irq_q        <= 1'b0;
    end else begin
      err_q        <= err_d;
      irq_status_q <= irq_status_d;
      ovr_q        <= ovr_d;
      irq_q        <= |(irq_status_d & irq_enable_d_i);
    end
  end

  assign irq_o = irq_q;
  assign ovr_wide = MaxNch'(ovr_q);

  logic unused_clear;
  assign unused_clear = ^{ovr_clear_all, clear_bits, idx_i[RegIdxW-1:3]};

  // COUNTERS
  logic [NumCnt-1:0]       cnt_inc;
  logic [NumCnt-1:0][31:0] cnt_q;

  always_comb begin
    cnt_inc              = '0;
    cnt_inc[CntOverrun]  = ev_overrun_i;
    cnt_inc[CntTrunc]    = ev_trunc_i;
    cnt_inc[CntLost]     = ev_lost_i;
    cnt_inc[CntGateDrop] = ev_gate_drop_i;
    cnt_inc[CntShots]    = ev_shot_i;
    cnt_inc[CntSweeps]   = ev_sweep_end_i;
    cnt_inc[CntSkipped]  = ev_skip_bank_i || ev_skip_split_i;
  end

  for (genvar c = 0; c < NumCnt; c++) begin : g_cnt
    logic clear;

    // Any write clears a counter, whatever its strobes.
    assign clear = write_i && sel_i == SelCnt && idx_i[2:0] == 3'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[c] <= '0;
      end else if (clear) begin
        cnt_q[c] <= 32'(cnt_inc[c]);
      end else if (cnt_inc[c] && cnt_q[c] != '1) begin
        cnt_q[c] <= cnt_q[c] + 32'd1;
      end
    end
  end

  // READ DATA
  logic [NumCnt:0][31:0] cnt_padded;

  assign cnt_padded = {32'd0, cnt_q};

  always_comb begin
    case (sel_i)
      SelErr:       rdata_o = AxiDw'(err_q);
      SelIrqStatus: rdata_o = AxiDw'(irq_status_q);
      SelOvrCh:     rdata_o = ovr_wide[32*idx_i[1:0]+:32];
      SelCnt:       rdata_o = cnt_padded[idx_i[2:0]];
      default:      rdata_o = '0;
    endcase
  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(nch_param_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT(irq_level_a, ##1 irq_o == |(irq_status_q & $past(irq_enable_d_i)))
  `NPA_ASSERT_KNOWN(irq_known_a, irq_o)
  `NPA_COVER(counter_clear_and_inc_c, g_cnt[0].clear && cnt_inc[0])

endmodule
