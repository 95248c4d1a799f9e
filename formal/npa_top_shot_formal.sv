// Formal harness that arms the block through its register port and checks the first shot.
module npa_top_shot_formal
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 16,
    parameter int unsigned CLK_PER_SAMPLE = 2,
    parameter int unsigned NBEAM          = 1,
    parameter int unsigned ADC_W          = 10,
    parameter int unsigned DLY_DEPTH      = 256,
    parameter int unsigned NLAW           = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      adc_strobe_i,
    input logic [NCH-1:0][ADC_W-1:0] adc_data_i,
    input logic [NCH-1:0]            adc_ovr_i,
    input logic                      trig_i,
    input logic                      m_rec_tready_i,
    input logic                      m_gate_tready_i
);

  // ARMING SCRIPT
  // Control with external trigger and trig_o, entry 0 of table 0 on law 0, a one-entry sweep
  // of bank A, a swap polled until it has applied, and the arm.
  localparam int unsigned Steps = 6;

  typedef struct packed {
    logic             read;
    logic [AxiAw-1:0] addr;
    logic [AxiDw-1:0] data;
  } step_t;

  function automatic step_t script_step(input logic [2:0] index);
    unique case (index)
      3'd0: return '{read: 1'b0, addr: RegCtrl, data: 32'h0000_0005};
      3'd1: return '{read: 1'b0, addr: RegSeqTable0, data: 32'h0000_0000};
      3'd2: return '{read: 1'b0, addr: RegSweepNext, data: 32'h0001_0002};
      3'd3: return '{read: 1'b0, addr: RegCmd, data: 32'h0000_0008};
      3'd4: return '{read: 1'b1, addr: RegStatus, data: 32'h0000_0000};
      default: return '{read: 1'b0, addr: RegCmd, data: 32'h0000_0001};
    endcase
  endfunction

  logic  [      2:0] step_q;
  logic              aw_done_q;
  logic              w_done_q;
  logic              ar_done_q;
  step_t             step;
  logic              script_busy;

  logic              awvalid;
  logic              wvalid;
  logic              arvalid;
  logic              awready;
  logic              wready;
  logic              arready;
  logic  [      1:0] bresp;
  logic              bvalid;
  logic  [AxiDw-1:0] rdata;
  logic  [      1:0] rresp;
  logic              rvalid;

  assign step        = script_step(step_q);
  assign script_busy = step_q < 3'(Steps);
  assign awvalid     = script_busy && !step.read && !aw_done_q;
  assign wvalid      = script_busy && !step.read && !w_done_q;
  assign arvalid     = script_busy && step.read && !ar_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= '0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      ar_done_q <= 1'b0;
    end else begin
      if (awvalid && awready) aw_done_q <= 1'b1;
      if (wvalid && wready) w_done_q <= 1'b1;
      if (arvalid && arready) ar_done_q <= 1'b1;
      if (bvalid) begin
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
        step_q    <= step_q + 1'b1;
      end
      if (rvalid) begin
        ar_done_q <= 1'b0;
        if (!rdata[4] && !rdata[5]) step_q <= step_q + 1'b1;
      end
    end
  end

  // DESIGN
  logic [   NCH-1:0] fire;
  logic              trig_out;
  logic [AxisDw-1:0] rec_tdata;
  logic [TuserW-1:0] rec_tuser;
  logic              rec_tlast;
  logic              rec_tvalid;
  logic [AxisDw-1:0] gate_tdata;
  logic [TuserW-1:0] gate_tuser;
  logic              gate_tlast;
  logic              gate_tvalid;
  logic              irq;

  npa_top #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM         (NBEAM),
      .ADC_W         (ADC_W),
      .DLY_DEPTH     (DLY_DEPTH),
      .NLAW          (NLAW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_strobe_i    (adc_strobe_i),
      .adc_data_i      (adc_data_i),
      .adc_ovr_i       (adc_ovr_i),
      .fire_o          (fire),
      .trig_i          (trig_i),
      .trig_o          (trig_out),
      .s_axil_awaddr_i (step.addr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (step.data),
      .s_axil_wstrb_i  (4'hF),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (step.addr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (1'b1),
      .m_rec_tdata_o   (rec_tdata),
      .m_rec_tuser_o   (rec_tuser),
      .m_rec_tlast_o   (rec_tlast),
      .m_rec_tvalid_o  (rec_tvalid),
      .m_rec_tready_i  (m_rec_tready_i),
      .m_gate_tdata_o  (gate_tdata),
      .m_gate_tuser_o  (gate_tuser),
      .m_gate_tlast_o  (gate_tlast),
      .m_gate_tvalid_o (gate_tvalid),
      .m_gate_tready_i (m_gate_tready_i),
      .irq_o           (irq)
  );

  // ENVIRONMENT
  // One reset at the start, and ADC strobes at least CLK_PER_SAMPLE cycles apart.
  logic       first_q = 1'b1;
  logic [3:0] gap_q;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gap_q <= '1;
    else gap_q <= adc_strobe_i ? 4'd1 : (gap_q != '1) ? gap_q + 1'b1 : gap_q;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (!adc_strobe_i || gap_q >= 4'(CLK_PER_SAMPLE));
  end

  // CHECKER
  npa_shot_check #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .MUST_FIRE     (1'b1)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_strobe_i    (adc_strobe_i),
      .trig_i          (trig_i),
      .trig_o          (trig_out),
      .s_axil_awaddr_i (step.addr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (step.data),
      .s_axil_wstrb_i  (4'hF),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (step.addr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (1'b1)
  );

endmodule
