// Top-level testbench of the TFM engine, checked against the transaction model.
`timescale 1ns / 1ps

module npa_tfm_tb
  import npa_tfm_tb_env_pkg::*;
  import npa_tfm_tb_tests_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned ASCAN_DEPTH    = 2048,
    parameter int unsigned NPIX_MAX       = 65536
);

  // CLOCK
  logic clk = 1'b0;

  always #1 clk = ~clk;

  npa_tfm_tb_if tbif (.clk(clk));

  // DUT
  logic [NCH-1:0][ADC_W-1:0] adc_data;
  logic [NCH-1:0]            fire;

  for (genvar ch = 0; ch < NCH; ch++) begin : g_adc
    assign adc_data[ch] = tbif.adc_data[ch][ADC_W-1:0];
  end
  assign tbif.fire = 128'(fire);

  npa_tfm_top #(
      .NCH           (NCH),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
      .ADC_W         (ADC_W),
      .ASCAN_DEPTH   (ASCAN_DEPTH),
      .NPIX_MAX      (NPIX_MAX)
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
      .m_img_tdata_o   (tbif.img_tdata),
      .m_img_tuser_o   (tbif.img_tuser),
      .m_img_tlast_o   (tbif.img_tlast),
      .m_img_tvalid_o  (tbif.img_tvalid),
      .m_img_tready_i  (tbif.img_tready),
      .irq_o           (tbif.irq)
  );

  // RESET VIEW
  always_ff @(posedge clk or negedge tbif.rst_n) begin
    if (!tbif.rst_n) begin
      tbif.reset_edges <= 0;
    end else if (tbif.reset_edges < 3) begin
      tbif.reset_edges <= tbif.reset_edges + 1;
    end
  end

  // Sampled at an edge, reset_edges below 2 means the cycle just ended was
  // still inside the synchronized reset.
  logic in_reset;

  assign in_reset = !tbif.rst_n || tbif.reset_edges < 2;

  // PROTOCOL CHECKS
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |->
                   !tbif.img_tvalid && !tbif.awready && !tbif.wready && !tbif.arready &&
                   !tbif.bvalid && !tbif.rvalid && fire == '0 && !tbif.trig_out && !tbif.irq)
  else $error("a port is active while the block is in reset");

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.img_tvalid && !tbif.img_tready |=>
                   tbif.img_tvalid && $stable(tbif.img_tdata) && $stable(tbif.img_tuser) &&
                   $stable(tbif.img_tlast))
  else $error("image beat changed or withdrawn before TREADY");

  a_tlast_valid :
  assert property (@(posedge clk) disable iff (in_reset) !tbif.img_tvalid |-> !tbif.img_tlast)
  else $error("TLAST high without TVALID");

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.bvalid && !tbif.bready |=> tbif.bvalid && $stable(tbif.bresp))
  else $error("BVALID withdrawn or BRESP changed before BREADY");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.rvalid && !tbif.rready |=>
                   tbif.rvalid && $stable(tbif.rdata) && $stable(tbif.rresp))
  else $error("RVALID withdrawn or read data changed before RREADY");

  a_fire_one_element :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(fire))
  else $error("more than one element fires");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (in_reset)
                   !$isunknown({tbif.img_tvalid, tbif.awready, tbif.wready, tbif.arready,
                                tbif.bvalid, tbif.rvalid, fire, tbif.trig_out, tbif.irq}))
  else $error("a control output is unknown");

  a_known_beat :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.img_tvalid |-> !$isunknown({tbif.img_tdata, tbif.img_tuser, tbif.img_tlast}))
  else $error("an image beat holds unknown bits");

  // TEST
  // The reset starts high and falls a moment after time zero, so that a random
  // start state sees a falling edge.
  initial begin
    npa_tfm_tests test;
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "t_tfm_regs";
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
    tbif.img_tready = 1'b0;
    test = new(tbif, name, seed, int'(NCH), int'(CLK_PER_SAMPLE), int'(ADC_W), int'(ASCAN_DEPTH),
               int'(NPIX_MAX));
    #0.25 tbif.rst_n = 1'b0;
    test.start();
    test.run();
  end

endmodule
