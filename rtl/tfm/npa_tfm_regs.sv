// Register file of the TFM engine: control, status, events, shadowed settings and tables.
`include "npa_assert.svh"

module npa_tfm_regs
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned ASCAN_DEPTH    = 2048,
    parameter int unsigned NPIX_MAX       = 65536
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

    // ADC OVERRANGE
    input logic           adc_strobe_i,
    input logic [NCH-1:0] adc_ovr_i,

    // ACTIVE SETTINGS
    output cfg_t                              cfg_o,
    output logic [     NCH-1:0][ WeightW-1:0] rx_weight_o,
    output logic [     NCH-1:0][ WeightW-1:0] tx_weight_o,
    output logic [     NCH-1:0][   GainW-1:0] gain_o,
    output logic [HilCoefs-1:0][HilCoefW-1:0] hilbert_o,
    output logic                              trig_ext_o,
    output logic                              continuous_o,
    output logic                              trig_out_en_o,
    output logic [        31:0]               wdog_o,

    // COMMANDS
    output logic arm_o,
    output logic disarm_o,
    output logic abort_o,
    input  logic commit_ok_i,
    output logic commit_pending_o,

    // EVENTS
    input logic ev_strobe_err_i,
    input logic ev_wdog_i,
    input logic ev_arm_refused_i,
    input logic ev_overrun_i,
    input logic ev_shot_i,
    input logic ev_frame_end_i,
    input logic ev_drop_i,
    input logic ev_abort_end_i,

    // STATUS
    input logic                armed_i,
    input phase_e              phase_i,
    input logic                in_frame_i,
    input logic                out_empty_i,
    input logic   [CountW-1:0] tx_index_i,

    output logic irq_o
);

  localparam int unsigned WordAw = AxiAw - 2;
  localparam int unsigned Shadows = 16;  // 0x100 to 0x13C
  localparam int unsigned OvrWords = 4;
  localparam int unsigned Counters = 4;
  localparam int unsigned IdxW = 8;

  // Byte lanes of a word
  function automatic logic [AxiDw-1:0] byte_mask(input logic [AxiDw/8-1:0] strobe);
    logic [AxiDw-1:0] mask;
    for (int unsigned lane = 0; lane < AxiDw / 8; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  // SHADOWED SETTINGS LAYOUT
  // Word s of the shadow sits at 0x100 + 4s. Masks give the stored bits, the rest read 0.
  localparam logic [Shadows-1:0][AxiDw-1:0] ShadowMask = '{
      32'h0000_000F,  // DC_SHIFT
      32'hFFFF_FFFF,  // SHOT_PERIOD
      32'h0000_00FF,  // FIRE_WIDTH
      32'h0000_001F,  // OUT_SHIFT
      32'h0000_0FFF,  // APERTURE
      32'h0000_FFFF,  // DZ
      32'h0000_FFFF,  // DX
      32'h007F_FFFF,  // Z0
      32'h00FF_FFFF,  // X_OFF
      32'h0000_0007,  // PITCH_M
      32'h0000_1FFF,  // GRID_NZ
      32'h0000_01FF,  // GRID_NX
      32'h00FF_FFFF,  // T0
      32'h0000_1FFF,  // LENGTH
      32'h0000_FFFF,  // START
      32'h00FF_FFFF  // TX_LIST
  };

  localparam logic [Shadows-1:0][AxiDw-1:0] ShadowReset = '{
      32'd0,  // DC_SHIFT
      32'd0,  // SHOT_PERIOD
      32'd8,  // FIRE_WIDTH
      32'd0,  // OUT_SHIFT
      32'd4095,  // APERTURE
      32'd1024,  // DZ
      32'd1024,  // DX
      32'd0,  // Z0
      32'd0,  // X_OFF
      32'd1,  // PITCH_M
      32'd16,  // GRID_NZ
      32'd16,  // GRID_NX
      32'd0,  // T0
      32'(ASCAN_DEPTH),  // LENGTH
      32'd0,  // START
      {8'd0, 8'd1, 8'(NCH), 8'd0}  // TX_LIST
  };

  localparam int unsigned ShTxList = 0;
  localparam int unsigned ShStart = 1;
  localparam int unsigned ShLength = 2;
  localparam int unsigned ShT0 = 3;
  localparam int unsigned ShNx = 4;
  localparam int unsigned ShNz = 5;
  localparam int unsigned ShPitch = 6;
  localparam int unsigned ShXOff = 7;
  localparam int unsigned ShZ0 = 8;
  localparam int unsigned ShDx = 9;
  localparam int unsigned ShDz = 10;
  localparam int unsigned ShAperture = 11;
  localparam int unsigned ShOutShift = 12;
  localparam int unsigned ShFireWidth = 13;
  localparam int unsigned ShShotPeriod = 14;
  localparam int unsigned ShDcShift = 15;

  // TABLE RESET VALUES
  function automatic logic [HilCoefs-1:0][HilCoefW-1:0] hilbert_reset();
    logic [HilCoefs-1:0][HilCoefW-1:0] table_value;
    for (int unsigned k = 0; k < HilCoefs; k++) begin
      table_value[k] = npa_hilbert_pkg::HilTable16[k];
    end
    return table_value;
  endfunction

  localparam logic [NCH-1:0][WeightW-1:0] WeightReset = {NCH{10'd1023}};
  localparam logic [NCH-1:0][GainW-1:0] GainReset = {NCH{16'h4000}};
  localparam logic [HilCoefs-1:0][HilCoefW-1:0] HilbertReset = hilbert_reset();

  // READ-ONLY WORDS
  localparam logic [AxiDw-1:0] Param0 = {15'd0, 5'(ADC_W), 4'(CLK_PER_SAMPLE), 8'(NCH)};
  localparam logic [AxiDw-1:0] Param1 = {
    19'd0, 5'($clog2(NPIX_MAX)), 3'd0, 5'($clog2(ASCAN_DEPTH))
  };
  localparam logic [AxiDw-1:0] Param2 = {16'd0, 8'(TSetup), 8'(HilDelay)};

  // REQUEST
  logic               req_valid;
  logic               req_write;
  logic [  AxiAw-1:0] req_addr;
  logic [  AxiDw-1:0] req_wdata;
  logic [AxiDw/8-1:0] req_wstrb;
  logic               resp_err;
  logic [  AxiDw-1:0] resp_rdata;

  npa_axil_slave u_axi (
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
  logic [WordAw-1:0] word;
  logic [ AxiAw-1:0] word_addr;
  logic [ AxiDw-1:0] wmask;
  logic              write;
  logic              full_word;
  logic [  IdxW-1:0] table_index;
  logic              hit_rx;
  logic              hit_tx;
  logic              hit_gain;
  logic              hit_hilbert;
  logic              hit_table;
  logic              table_in_range;
  logic              hit_shadow;
  logic [       3:0] shadow_index;
  logic              hit_ovr;
  logic [       1:0] ovr_index;
  logic              hit_counter;
  logic [       1:0] counter_index;

  logic              unused_byte_addr;

  assign word = req_addr[AxiAw-1:2];
  assign unused_byte_addr = ^req_addr[1:0];
  assign word_addr = {word, 2'b00};
  assign wmask = byte_mask(req_wstrb);
  assign write = req_valid && req_write;
  assign full_word = &req_wstrb;
  assign table_index = {1'b0, word[6:0]};

  assign hit_rx = word_addr[11:9] == TabRxWeight[11:9];
  assign hit_tx = word_addr[11:9] == TabTxWeight[11:9];
  assign hit_gain = word_addr[11:9] == TabGainTrim[11:9];
  assign hit_hilbert = word_addr[11:6] == TabHilbert[11:6];
  assign hit_table = hit_rx || hit_tx || hit_gain || hit_hilbert;
  assign table_in_range = hit_hilbert ? 1'b1 : 32'(table_index) < NCH;

  assign hit_shadow = word_addr[11:6] == 6'b0001_00;
  assign shadow_index = word[3:0];
  assign hit_ovr = word_addr[11:4] == 8'h03;
  assign ovr_index = word[1:0];
  assign hit_counter = word_addr[11:4] == 8'h04;
  assign counter_index = word[1:0];

  // CONTROL REGISTERS
  logic [        2:0] ctrl_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [       31:0] wdog_q;
  logic               write_ctrl;
  logic               write_irq_enable;
  logic               write_wdog;

  assign write_ctrl = write && word_addr == RegCtrl;
  assign write_irq_enable = write && word_addr == RegIrqEnable;
  assign write_wdog = write && word_addr == RegWdog;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      irq_enable_q <= '0;
      wdog_q       <= 32'(WdogReset);
    end else begin
      if (write_ctrl) begin
        ctrl_q <= (ctrl_q & ~wmask[2:0]) | (req_wdata[2:0] & wmask[2:0]);
      end
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~wmask[IrqBits-1:0]) | (req_wdata[IrqBits-1:0] &
                        wmask[IrqBits-1:0]);
      end
      if (write_wdog) begin
        wdog_q <= (wdog_q & ~wmask) | (req_wdata & wmask);
      end
    end
  end

  // COMMANDS
  // Pulses leave one cycle after the write, so they are acted on in h + 2.
  logic write_cmd;
  logic cmd_arm;
  logic cmd_disarm;
  logic cmd_abort;
  logic cmd_commit;
  logic arm_q;
  logic disarm_q;
  logic abort_q;

  assign write_cmd = write && word_addr == RegCmd && req_wstrb[0];
  assign cmd_arm = write_cmd && req_wdata[CmdArm];
  assign cmd_disarm = write_cmd && req_wdata[CmdDisarm];
  assign cmd_abort = write_cmd && req_wdata[CmdAbort];
  assign cmd_commit = write_cmd && req_wdata[CmdCommit];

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

  // SHADOWED SETTINGS
  logic [Shadows-1:0][AxiDw-1:0] shadow_q;
  logic [Shadows-1:0][AxiDw-1:0] shadow_d;
  logic [Shadows-1:0][AxiDw-1:0] active_q;
  logic                          write_shadow;

  assign write_shadow = write && hit_shadow;

  always_comb begin
    shadow_d = shadow_q;
    if (write_shadow) begin
      shadow_d[shadow_index] = ((shadow_q[shadow_index] & ~wmask) | (req_wdata & wmask)) &
          ShadowMask[shadow_index];
      if (shadow_index == 4'(ShFireWidth) && shadow_d[ShFireWidth][7:0] == 8'd0) begin
        shadow_d[ShFireWidth][7:0] = 8'd1;
      end
    end
  end

  // GRID CHECK
  // The products and field checks are formed on the next shadow value and registered, so
  // they always match the shadow of the current cycle, even for a commit that applies right
  // after a write. Only the compares against build constants are left for the commit cycle.
  localparam int unsigned ListW = 2 * CountW + 1;
  localparam int unsigned PixW = NxW + NzW;

  logic [    NxW-1:0] next_nx;
  logic [    NzW-1:0] next_nz;
  logic [        2:0] next_m;
  logic [LengthW-1:0] next_length;
  logic [ CountW-1:0] next_first;
  logic [ CountW-1:0] next_count;
  logic [ CountW-1:0] next_stride;
  logic               next_fields_ok;
  logic [   PixW-1:0] pixels_q;
  logic [  ListW-1:0] last_element_q;
  logic               list_empty_q;
  logic               fields_ok_q;
  logic               grid_ok;

  assign next_nx = shadow_d[ShNx][NxW-1:0];
  assign next_nz = shadow_d[ShNz][NzW-1:0];
  assign next_m = shadow_d[ShPitch][2:0];
  assign next_length = shadow_d[ShLength][LengthW-1:0];
  assign next_first = shadow_d[ShTxList][7:0];
  assign next_count = shadow_d[ShTxList][15:8];
  assign next_stride = shadow_d[ShTxList][23:16];

  always_comb begin
    next_fields_ok = 1'b1;
    if (next_nx[1:0] != 2'd0 || next_nx < NxW'(16) || next_nx > NxW'(256)) begin
      next_fields_ok = 1'b0;
    end
    if (next_nz == '0) begin
      next_fields_ok = 1'b0;
    end
    if (next_m != 3'd1 && next_m != 3'd2 && next_m != 3'd4) begin
      next_fields_ok = 1'b0;
    end
    // A list that repeats an element may not run past NCH transmits, or the image sums wrap.
    if (32'(next_count) > NCH) begin
      next_fields_ok = 1'b0;
    end
    if (next_length[1:0] != 2'd0 || next_length < LengthW'(64) ||
        32'(next_length) > ASCAN_DEPTH) begin
      next_fields_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixels_q       <= PixW'(256);
      last_element_q <= ListW'(NCH - 1);
      list_empty_q   <= 1'b0;
      fields_ok_q    <= 1'b1;
    end else begin
      pixels_q       <= PixW'(next_nx) * PixW'(next_nz);
      last_element_q <= ListW'(next_first) + ListW'(next_count - 8'd1) * ListW'(next_stride);
      list_empty_q   <= next_count == '0;
      fields_ok_q    <= next_fields_ok;
    end
  end

  assign grid_ok = fields_ok_q && 32'(pixels_q) <= NPIX_MAX &&
      (list_empty_q || 32'(last_element_q) <= NCH - 1);

  // COMMIT
  logic commit_pending_q;
  logic commit_apply;
  logic commit_refuse;

  assign commit_apply  = commit_pending_q && commit_ok_i && grid_ok;
  assign commit_refuse = commit_pending_q && commit_ok_i && !grid_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q         <= ShadowReset;
      active_q         <= ShadowReset;
      commit_pending_q <= 1'b0;
    end else begin
      shadow_q         <= shadow_d;
      commit_pending_q <= (commit_pending_q && !commit_ok_i) || cmd_commit;
      if (commit_apply) begin
        active_q <= shadow_q;
      end
    end
  end

  // TABLES
  logic                              table_write;
  logic [     NCH-1:0][ WeightW-1:0] rx_shadow;
  logic [     NCH-1:0][ WeightW-1:0] tx_shadow;
  logic [     NCH-1:0][   GainW-1:0] gain_shadow;
  logic [HilCoefs-1:0][HilCoefW-1:0] hilbert_shadow;

  assign table_write = write && hit_table && table_in_range && full_word;

  npa_tfm_regs_table #(
      .ENTRIES    (NCH),
      .WIDTH      (WeightW),
      .RESET_VALUE(WeightReset)
  ) u_rx_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (table_write && hit_rx),
      .index_i (table_index),
      .wdata_i (req_wdata[WeightW-1:0]),
      .commit_i(commit_apply),
      .shadow_o(rx_shadow),
      .active_o(rx_weight_o)
  );

  npa_tfm_regs_table #(
      .ENTRIES    (NCH),
      .WIDTH      (WeightW),
      .RESET_VALUE(WeightReset)
  ) u_tx_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (table_write && hit_tx),
      .index_i (table_index),
      .wdata_i (req_wdata[WeightW-1:0]),
      .commit_i(commit_apply),
      .shadow_o(tx_shadow),
      .active_o(tx_weight_o)
  );

  npa_tfm_regs_table #(
      .ENTRIES    (NCH),
      .WIDTH      (GainW),
      .RESET_VALUE(GainReset)
  ) u_gain (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (table_write && hit_gain),
      .index_i (table_index),
      .wdata_i (req_wdata[GainW-1:0]),
      .commit_i(commit_apply),
      .shadow_o(gain_shadow),
      .active_o(gain_o)
  );

  npa_tfm_regs_table #(
      .ENTRIES    (HilCoefs),
      .WIDTH      (HilCoefW),
      .RESET_VALUE(HilbertReset)
  ) u_hilbert (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (table_write && hit_hilbert),
      .index_i ({4'd0, table_index[3:0]}),
      .wdata_i (req_wdata[HilCoefW-1:0]),
      .commit_i(commit_apply),
      .shadow_o(hilbert_shadow),
      .active_o(hilbert_o)
  );

  // EVENTS
  logic [    ErrBits-1:0]       err_clear;
  logic [    IrqBits-1:0]       irq_clear;
  logic [OvrWords*32-1:0]       ovr_clear;
  logic [   Counters-1:0]       count_clear;
  logic [    ErrBits-1:0]       err_q;
  logic [    IrqBits-1:0]       irq_q;
  logic [OvrWords*32-1:0]       ovr_q;
  logic [   Counters-1:0][31:0] count_q;

  always_comb begin
    err_clear   = '0;
    irq_clear   = '0;
    ovr_clear   = '0;
    count_clear = '0;
    if (write && word_addr == RegErr) begin
      err_clear = req_wdata[ErrBits-1:0] & wmask[ErrBits-1:0];
    end
    if (write && word_addr == RegIrqStatus) begin
      irq_clear = req_wdata[IrqBits-1:0] & wmask[IrqBits-1:0];
    end
    if (write && hit_ovr) begin
      ovr_clear[32*ovr_index+:32] = req_wdata & wmask;
    end
    if (write && hit_counter) begin
      count_clear[counter_index] = 1'b1;
    end
  end

  npa_tfm_regs_events #(
      .NCH(NCH)
  ) u_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_strobe_i    (adc_strobe_i),
      .adc_ovr_i       (adc_ovr_i),
      .ev_strobe_err_i (ev_strobe_err_i),
      .ev_wdog_i       (ev_wdog_i),
      .ev_arm_refused_i(ev_arm_refused_i),
      .ev_overrun_i    (ev_overrun_i),
      .ev_shot_i       (ev_shot_i),
      .ev_frame_end_i  (ev_frame_end_i),
      .ev_drop_i       (ev_drop_i),
      .ev_abort_end_i  (ev_abort_end_i),
      .commit_apply_i  (commit_apply),
      .commit_refuse_i (commit_refuse),
      .err_clear_i     (err_clear),
      .irq_clear_i     (irq_clear),
      .ovr_clear_i     (ovr_clear),
      .count_clear_i   (count_clear),
      .err_o           (err_q),
      .irq_o           (irq_q),
      .ovr_o           (ovr_q),
      .count_o         (count_q)
  );

  // READ DATA
  logic [AxiDw-1:0] status_word;
  logic [AxiDw-1:0] table_word;
  logic [AxiDw-1:0] read_word;
  logic             mapped;

  assign status_word = {
    8'd0, tx_index_i, 10'd0, out_empty_i, commit_pending_q, in_frame_i, phase_i, armed_i
  };

  // Entries are picked by compare, so no index reaches past the last entry.
  always_comb begin
    table_word = '0;
    if (hit_hilbert) begin
      table_word = AxiDw'(hilbert_shadow[table_index[3:0]]);
    end else begin
      for (int unsigned entry = 0; entry < NCH; entry++) begin
        if (table_index == IdxW'(entry)) begin
          if (hit_rx) begin
            table_word = AxiDw'(rx_shadow[entry]);
          end else if (hit_tx) begin
            table_word = AxiDw'(tx_shadow[entry]);
          end else if (hit_gain) begin
            table_word = AxiDw'(gain_shadow[entry]);
          end
        end
      end
    end
  end

  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    if (hit_table) begin
      read_word = table_word;
      mapped    = table_in_range;
    end else if (hit_shadow) begin
      read_word = shadow_q[shadow_index];
    end else if (hit_ovr) begin
      read_word = ovr_q[32*ovr_index+:32];
    end else if (hit_counter) begin
      read_word = count_q[counter_index];
    end else begin
      case (word_addr)
        RegId:        read_word = IdWord;
        RegParam0:    read_word = Param0;
        RegParam1:    read_word = Param1;
        RegParam2:    read_word = Param2;
        RegCtrl:      read_word = AxiDw'(ctrl_q);
        RegCmd:       read_word = '0;
        RegStatus:    read_word = status_word;
        RegErr:       read_word = AxiDw'(err_q);
        RegIrqStatus: read_word = AxiDw'(irq_q);
        RegIrqEnable: read_word = AxiDw'(irq_enable_q);
        RegWdog:      read_word = wdog_q;
        default:      mapped = 1'b0;
      endcase
    end
  end

  // Unmapped addresses, and tables written with a partial strobe, answer SLVERR.
  assign resp_err   = !mapped || (req_write && hit_table && !full_word);
  assign resp_rdata = read_word;

  // OUTPUTS
  always_comb begin
    cfg_o             = '0;
    cfg_o.tx_first    = active_q[ShTxList][ElemW-1:0];
    cfg_o.tx_count    = active_q[ShTxList][15:8];
    cfg_o.tx_stride   = active_q[ShTxList][23:16];
    cfg_o.start       = active_q[ShStart][StartW-1:0];
    cfg_o.length      = active_q[ShLength][LengthW-1:0];
    cfg_o.t0          = active_q[ShT0][T0W-1:0];
    cfg_o.nx          = active_q[ShNx][NxW-1:0];
    cfg_o.nz          = active_q[ShNz][NzW-1:0];
    cfg_o.pitch_m     = active_q[ShPitch][2:0];
    cfg_o.x_off       = active_q[ShXOff][XOffW-1:0];
    cfg_o.z0          = active_q[ShZ0][Z0W-1:0];
    cfg_o.dx          = active_q[ShDx][StepW-1:0];
    cfg_o.dz          = active_q[ShDz][StepW-1:0];
    cfg_o.aperture    = active_q[ShAperture][ApertureW-1:0];
    cfg_o.out_shift   = active_q[ShOutShift][OutShiftW-1:0];
    cfg_o.fire_width  = active_q[ShFireWidth][7:0];
    cfg_o.shot_period = active_q[ShShotPeriod];
    cfg_o.dc_shift    = active_q[ShDcShift][3:0];
  end

  assign trig_ext_o       = ctrl_q[CtrlTrigExt];
  assign continuous_o     = ctrl_q[CtrlContinuous];
  assign trig_out_en_o    = ctrl_q[CtrlTrigOutEn];
  assign wdog_o           = wdog_q;
  assign arm_o            = arm_q;
  assign disarm_o         = disarm_q;
  assign abort_o          = abort_q;
  assign commit_pending_o = commit_pending_q;
  assign irq_o            = |(irq_q & irq_enable_q);

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_nch_param, NCH >= 16 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(a_reset_grid_ok, ASCAN_DEPTH % 4 == 0 && ASCAN_DEPTH >= 64)
  `NPA_ASSERT(one_command_a, $onehot0({arm_o, disarm_o, abort_o}))
  `NPA_ASSERT(commit_only_when_ok_a, commit_apply |-> commit_ok_i)
  `NPA_ASSERT(active_list_in_range_a, cfg_o.tx_count != '0 |-> 32'(cfg_o.tx_first) < NCH)
  `NPA_ASSERT(active_grid_legal_a,
              cfg_o.nx[1:0] == 2'd0 && cfg_o.nz != '0 && cfg_o.fire_width != 8'd0)
  `NPA_ASSERT_KNOWN(cfg_known_a, cfg_o)
  `NPA_ASSERT_KNOWN(pulses_known_a, {arm_o, disarm_o, abort_o, commit_pending_o, irq_o})
  `NPA_COVER(commit_refused_c, commit_refuse)
  `NPA_COVER(commit_waits_c, commit_pending_q && !commit_ok_i)

endmodule
