// Coded transmit beamformer, top level.
`include "npa_assert.svh"

module npa_txc_top
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned DAC_W          = 12,
    parameter int unsigned WAVE_DEPTH     = 1024,
    parameter int unsigned NWAVE          = 8,
    parameter int unsigned NLAW           = 256,
    parameter int unsigned CLK_PER_SAMPLE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic strobe_i,

    // DAC WORDS AND ENABLES
    output logic [NCH-1:0][DAC_W-1:0] tx_data_o,
    output logic [NCH-1:0]            tx_en_o,

    // TRIGGER
    input  logic trig_i,
    output logic trig_o,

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

    output logic irq_o
);

  localparam int unsigned Groups = NCH / 4;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned LawW = $clog2(NLAW);
  localparam int unsigned EntryW = $clog2(2 * NLAW);
  localparam int unsigned LawRowW = $clog2(NLAW / 2 * Groups);
  localparam int unsigned WaveRowW = $clog2(WAVE_DEPTH / 4);
  localparam int unsigned ElemW = $clog2(NCH);
  localparam int unsigned RowBits = 4 * DAC_W;
  localparam int unsigned TabW = LawW + TxcWaveIdxW;

  // RESET
  logic rst_n;

  npa_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SETTINGS AND CONTROL
  txc_cfg_t                                    cfg;
  logic           [           31:0]            prf_next;
  txc_desc_t      [      NWAVE-1:0]            desc;
  logic           [            1:0]            banks;
  logic           [ TxcSeqLenW-1:0]            seq_len;
  logic                                        trig_ext;
  logic                                        continuous;
  logic                                        arm;
  logic                                        disarm;
  logic                                        abort;
  logic                                        boundary;

  // EVENTS AND STATUS
  logic                                        ev_strobe_err;
  logic                                        ev_wdog;
  logic                                        ev_bank;
  logic                                        ev_clip;
  logic                                        ev_arm_refused;
  logic                                        ev_shot;
  logic                                        ev_overrun;
  logic                                        ev_sweep_end;
  logic                                        ev_abort_end;
  logic                                        armed;
  logic                                        busy;
  logic                                        next_ready;
  logic                                        held;
  txc_phase_e                                  phase;
  logic           [     EntryW-1:0]            pos;

  // SEQUENCE TABLE AND FETCH
  logic                                        tab_re;
  logic           [     EntryW-1:0]            tab_addr;
  logic           [       TabW-1:0]            tab_rdata;
  logic                                        fetch_start;
  logic           [       LawW-1:0]            fetch_law;
  logic           [TxcWaveIdxW-1:0]            fetch_select;
  logic                                        fetch_busy;
  logic                                        fetch_done;
  logic                                        fetch_skip;
  logic                                        load_valid;
  logic           [     GroupW-1:0]            load_group;
  txc_load_t      [            3:0]            load;

  // LAW MEMORY
  logic                                        mem_fetch_req;
  logic                                        mem_fetch_bank;
  logic           [    LawRowW-1:0]            mem_fetch_addr;
  logic                                        mem_fetch_rvalid;
  txc_law_entry_t [            3:0]            mem_fetch_rdata;
  logic                                        law_req;
  logic                                        law_we;
  logic                                        law_bank;
  logic           [    LawRowW-1:0]            law_addr;
  txc_law_entry_t [            3:0]            law_wdata;
  logic                                        law_gnt;
  logic                                        law_rvalid;
  txc_law_entry_t [            3:0]            law_rdata;

  // CHANNELS
  logic                                        fire;
  logic                                        chan_abort;
  logic           [     TxcEnW-1:0]            en_lead;
  logic           [     TxcEnW-1:0]            en_tail;
  logic                                        blank;
  logic           [        NCH-1:0]            chan_busy;
  logic           [        NCH-1:0]            chan_clip;
  logic                                        any_busy_q;
  logic                                        any_clip_q;
  logic                                        wave_req;
  logic                                        wave_we;
  logic                                        wave_bcast;
  logic           [      ElemW-1:0]            wave_elem;
  logic           [   WaveRowW-1:0]            wave_row;
  logic           [    RowBits-1:0]            wave_wdata;
  logic           [    RowBits-1:0]            wave_rdata;
  logic           [    RowBits-1:0]            chan_wave_rdata  [NCH];
  logic           [        NCH-1:0][DAC_W-1:0] chan_data;
  logic           [        NCH-1:0]            chan_en;

  // REGISTERS
  npa_txc_regs #(
      .NCH           (NCH),
      .DAC_W         (DAC_W),
      .WAVE_DEPTH    (WAVE_DEPTH),
      .NWAVE         (NWAVE),
      .NLAW          (NLAW),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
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
      .cfg_o           (cfg),
      .prf_next_o      (prf_next),
      .desc_o          (desc),
      .banks_o         (banks),
      .seq_len_o       (seq_len),
      .trig_ext_o      (trig_ext),
      .continuous_o    (continuous),
      .arm_o           (arm),
      .disarm_o        (disarm),
      .abort_o         (abort),
      .boundary_i      (boundary),
      .ev_strobe_err_i (ev_strobe_err),
      .ev_wdog_i       (ev_wdog),
      .ev_bank_i       (ev_bank),
      .ev_clip_i       (ev_clip),
      .ev_arm_refused_i(ev_arm_refused),
      .ev_shot_i       (ev_shot),
      .ev_overrun_i    (ev_overrun),
      .ev_sweep_end_i  (ev_sweep_end),
      .ev_abort_end_i  (ev_abort_end),
      .armed_i         (armed),
      .busy_i          (busy),
      .next_ready_i    (next_ready),
      .held_i          (held),
      .phase_i         (phase),
      .pos_i           (pos),
      .law_req_o       (law_req),
      .law_we_o        (law_we),
      .law_bank_o      (law_bank),
      .law_addr_o      (law_addr),
      .law_wdata_o     (law_wdata),
      .law_gnt_i       (law_gnt),
      .law_rvalid_i    (law_rvalid),
      .law_rdata_i     (law_rdata),
      .tab_re_i        (tab_re),
      .tab_addr_i      (tab_addr),
      .tab_rdata_o     (tab_rdata),
      .chan_busy_i     (any_busy_q),
      .wave_req_o      (wave_req),
      .wave_we_o       (wave_we),
      .wave_bcast_o    (wave_bcast),
      .wave_elem_o     (wave_elem),
      .wave_row_o      (wave_row),
      .wave_wdata_o    (wave_wdata),
      .wave_rdata_i    (wave_rdata),
      .irq_o           (irq_o)
  );

  // SEQUENCER
  npa_txc_seq #(
      .NCH           (NCH),
      .NLAW          (NLAW),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .strobe_i        (strobe_i && rst_n),
      .trig_i          (trig_i),
      .cfg_i           (cfg),
      .prf_next_i      (prf_next),
      .seq_len_i       (seq_len),
      .trig_ext_i      (trig_ext),
      .continuous_i    (continuous),
      .arm_i           (arm),
      .disarm_i        (disarm),
      .abort_i         (abort),
      .boundary_o      (boundary),
      .tab_re_o        (tab_re),
      .tab_addr_o      (tab_addr),
      .tab_rdata_i     (tab_rdata),
      .fetch_start_o   (fetch_start),
      .fetch_law_o     (fetch_law),
      .fetch_select_o  (fetch_select),
      .fetch_busy_i    (fetch_busy),
      .fetch_done_i    (fetch_done),
      .fetch_skip_i    (fetch_skip),
      .load_valid_i    (load_valid),
      .load_i          (load),
      .fire_o          (fire),
      .chan_abort_o    (chan_abort),
      .en_lead_o       (en_lead),
      .en_tail_o       (en_tail),
      .clip_i          (any_clip_q),
      .blank_o         (blank),
      .trig_o          (trig_o),
      .ev_strobe_err_o (ev_strobe_err),
      .ev_wdog_o       (ev_wdog),
      .ev_bank_o       (ev_bank),
      .ev_clip_o       (ev_clip),
      .ev_arm_refused_o(ev_arm_refused),
      .ev_shot_o       (ev_shot),
      .ev_overrun_o    (ev_overrun),
      .ev_sweep_end_o  (ev_sweep_end),
      .ev_abort_end_o  (ev_abort_end),
      .armed_o         (armed),
      .busy_o          (busy),
      .next_ready_o    (next_ready),
      .held_o          (held),
      .phase_o         (phase),
      .pos_o           (pos)
  );

  // LAW MEMORY AND FETCH
  npa_txc_lawmem #(
      .NCH (NCH),
      .NLAW(NLAW)
  ) u_lawmem (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .fetch_req_i   (mem_fetch_req),
      .fetch_bank_i  (mem_fetch_bank),
      .fetch_addr_i  (mem_fetch_addr),
      .fetch_rvalid_o(mem_fetch_rvalid),
      .fetch_rdata_o (mem_fetch_rdata),
      .reg_req_i     (law_req),
      .reg_we_i      (law_we),
      .reg_bank_i    (law_bank),
      .reg_addr_i    (law_addr),
      .reg_wdata_i   (law_wdata),
      .reg_gnt_o     (law_gnt),
      .reg_rvalid_o  (law_rvalid),
      .reg_rdata_o   (law_rdata)
  );

  npa_txc_fetch #(
      .NCH  (NCH),
      .NWAVE(NWAVE),
      .NLAW (NLAW)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (fetch_start),
      .entry_law_i   (fetch_law),
      .entry_select_i(fetch_select),
      .bank_allow_i  (banks),
      .desc_i        (desc),
      .busy_o        (fetch_busy),
      .done_o        (fetch_done),
      .skip_o        (fetch_skip),
      .fetch_req_o   (mem_fetch_req),
      .fetch_bank_o  (mem_fetch_bank),
      .fetch_addr_o  (mem_fetch_addr),
      .fetch_rvalid_i(mem_fetch_rvalid),
      .fetch_rdata_i (mem_fetch_rdata),
      .load_valid_o  (load_valid),
      .load_group_o  (load_group),
      .load_o        (load)
  );

  // LOAD DECODE
  // One register stage carries the load bus to the elements across the die.
  logic                   load_valid_q;
  logic      [GroupW-1:0] load_group_q;
  txc_load_t [       3:0] load_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_group_q <= '0;
      load_q       <= '0;
    end else begin
      load_valid_q <= load_valid;
      if (load_valid) begin
        load_group_q <= load_group;
        load_q       <= load;
      end
    end
  end

  // ELEMENTS
  for (genvar element = 0; element < NCH; element++) begin : g_chan
    logic chan_next_we;
    logic chan_wave_req;

    assign chan_next_we  = load_valid_q && load_group_q == GroupW'(element / 4);
    assign chan_wave_req = wave_req && (wave_bcast || wave_elem == ElemW'(element));

    npa_txc_chan #(
        .DAC_W     (DAC_W),
        .WAVE_DEPTH(WAVE_DEPTH)
    ) u_chan (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .next_we_i   (chan_next_we),
        .next_i      (load_q[element%4]),
        .fire_i      (fire),
        .en_lead_i   (en_lead),
        .en_tail_i   (en_tail),
        .abort_i     (chan_abort),
        .busy_o      (chan_busy[element]),
        .clip_o      (chan_clip[element]),
        .tx_data_o   (chan_data[element]),
        .tx_en_o     (chan_en[element]),
        .wave_req_i  (chan_wave_req),
        .wave_we_i   (wave_we),
        .wave_row_i  (wave_row),
        .wave_wdata_i(wave_wdata),
        .wave_rdata_o(chan_wave_rdata[element])
    );
  end

  assign wave_rdata = chan_wave_rdata[wave_elem];

  // ELEMENT FLAGS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      any_busy_q <= 1'b0;
      any_clip_q <= 1'b0;
    end else begin
      any_busy_q <= |chan_busy;
      any_clip_q <= |chan_clip;
    end
  end

  // OUTPUTS
  // After an abort the outputs are blanked here until the next fire, because the elements
  // take up to two cycles to fall silent.
  for (genvar element = 0; element < NCH; element++) begin : g_out
    assign tx_data_o[element] = blank ? '0 : chan_data[element];
    assign tx_en_o[element]   = chan_en[element] && !blank;
  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(
      top_param_a,
      NCH >= 16 && NCH <= 128 && NCH % 4 == 0 && DAC_W >= 8 && DAC_W <= 14 && WAVE_DEPTH >= 256 && WAVE_DEPTH <= 4096 && NWAVE >= 2 && NWAVE <= 16 && NLAW >= 32 && NLAW <= 256 && CLK_PER_SAMPLE >= 2 && CLK_PER_SAMPLE <= 8)
  `NPA_ASSERT(quiet_when_idle_a, phase == TxcPhaseIdle && $past(phase == TxcPhaseIdle)
                                 && !any_busy_q |-> tx_en_o == '0)
  `NPA_ASSERT(trig_is_fire_a, trig_o == fire)
  `NPA_ASSERT(shot_outlasts_elements_a, $fell(phase == TxcPhasePlay) && !$past(abort)
                                        |-> !(|chan_en))
  `NPA_ASSERT_KNOWN(outputs_known_a, {tx_en_o, trig_o, irq_o})

endmodule
