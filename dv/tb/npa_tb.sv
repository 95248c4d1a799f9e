// Top-level testbench of the beamformer, checked against the transaction model.
`timescale 1ns / 1ps

module npa_tb
  import npa_pkg::*;
  import npa_tb_pkg::*;
  import npa_tb_env_pkg::*;
  import npa_tb_tests_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned NBEAM          = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned DLY_DEPTH      = 1024,
    parameter int unsigned NLAW           = 256
);

  // CLOCK
  logic clk = 1'b0;

  always #1 clk = ~clk;

  npa_tb_if tbif (.clk(clk));

  // DUT
  logic [NCH-1:0][ADC_W-1:0] adc_data;
  logic [NCH-1:0]            fire;

  for (genvar ch = 0; ch < NCH; ch++) begin : g_adc
    assign adc_data[ch] = tbif.adc_data[ch][ADC_W-1:0];
  end
  assign tbif.fire = MaxNch'(fire);

  npa_top #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .NBEAM         (NBEAM),
      .ADC_W         (ADC_W),
      .DLY_DEPTH     (DLY_DEPTH),
      .NLAW          (NLAW)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (tbif.rst_n),
      .adc_strobe_i    (tbif.adc_strobe),
      .adc_data_i      (adc_data),
      .adc_ovr_i       (tbif.adc_ovr[NCH-1:0]),
      .fire_o          (fire),
      .trig_i          (tbif.trig_in),
      .trig_o          (tbif.trig_out),
      .s_axil_awaddr_i (tbif.awaddr),
      .s_axil_awvalid_i(tbif.awvalid),
      .s_axil_awready_o(tbif.awready),
      .s_axil_wdata_i  (tbif.wdata),
      .s_axil_wstrb_i  (tbif.wstrb),
      .s_axil_wvalid_i (tbif.wvalid),
      .s_axil_wready_o (tbif.wready),
      .s_axil_bresp_o  (tbif.bresp),
      .s_axil_bvalid_o (tbif.bvalid),
      .s_axil_bready_i (tbif.bready),
      .s_axil_araddr_i (tbif.araddr),
      .s_axil_arvalid_i(tbif.arvalid),
      .s_axil_arready_o(tbif.arready),
      .s_axil_rdata_o  (tbif.rdata),
      .s_axil_rresp_o  (tbif.rresp),
      .s_axil_rvalid_o (tbif.rvalid),
      .s_axil_rready_i (tbif.rready),
      .m_rec_tdata_o   (tbif.rec_tdata),
      .m_rec_tuser_o   (tbif.rec_tuser),
      .m_rec_tlast_o   (tbif.rec_tlast),
      .m_rec_tvalid_o  (tbif.rec_tvalid),
      .m_rec_tready_i  (tbif.rec_tready),
      .m_gate_tdata_o  (tbif.gate_tdata),
      .m_gate_tuser_o  (tbif.gate_tuser),
      .m_gate_tlast_o  (tbif.gate_tlast),
      .m_gate_tvalid_o (tbif.gate_tvalid),
      .m_gate_tready_i (tbif.gate_tready),
      .irq_o           (tbif.irq)
  );

  // TEST
  // The reset starts high and falls a moment after time zero, so that a
  // random start state sees a falling edge.
  initial begin
    npa_tests test;
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "t_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    tbif.rst_n = 1'b1;
    tbif.adc_strobe = 1'b0;
    tbif.adc_data = '0;
    tbif.adc_ovr = '0;
    tbif.trig_in = 1'b0;
    tbif.awaddr = '0;
    tbif.awvalid = 1'b0;
    tbif.wdata = '0;
    tbif.wstrb = '0;
    tbif.wvalid = 1'b0;
    tbif.bready = 1'b0;
    tbif.araddr = '0;
    tbif.arvalid = 1'b0;
    tbif.rready = 1'b0;
    tbif.rec_tready = 1'b0;
    tbif.gate_tready = 1'b0;
    test = new(
        tbif,
        name,
        seed,
        int'(NCH),
        int'(CLK_PER_SAMPLE),
        int'(NBEAM),
        int'(ADC_W),
        int'(DLY_DEPTH),
        int'(NLAW)
    );
    #0.25 tbif.rst_n = 1'b0;
    test.start();
    test.run();
  end

endmodule
