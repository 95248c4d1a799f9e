// Top-level testbench of the coded transmit beamformer, checked against the transaction model.
`timescale 1ns / 1ps

module npa_txc_tb
  import npa_txc_tb_env_pkg::*;
  import npa_txc_tb_tests_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned DAC_W          = 12,
    parameter int unsigned WAVE_DEPTH     = 1024,
    parameter int unsigned NWAVE          = 8,
    parameter int unsigned NLAW           = 256,
    parameter int unsigned CLK_PER_SAMPLE = 4
);

  // CLOCK
  logic clk = 1'b0;

  always #1 clk = ~clk;

  npa_txc_tb_if tbif (.clk(clk));

  // DUT
  logic [NCH-1:0][DAC_W-1:0] tx_data;
  logic [NCH-1:0]            tx_en;

  for (genvar ch = 0; ch < npa_txc_tb_env_pkg::MaxNch; ch++) begin : g_out
    if (ch < NCH) begin : g_used
      assign tbif.tx_data[ch] = 14'(signed'(tx_data[ch]));
      assign tbif.tx_en[ch]   = tx_en[ch];
    end else begin : g_unused
      assign tbif.tx_data[ch] = '0;
      assign tbif.tx_en[ch]   = 1'b0;
    end
  end

  npa_txc_top #(
      .NCH           (NCH),
      .DAC_W         (DAC_W),
      .WAVE_DEPTH    (WAVE_DEPTH),
      .NWAVE         (NWAVE),
      .NLAW          (NLAW),
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (tbif.rst_n),
      .strobe_i        (tbif.strobe),
      .tx_data_o       (tx_data),
      .tx_en_o         (tx_en),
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
                   tx_en == '0 && tx_data == '0 && !tbif.awready && !tbif.wready &&
                   !tbif.arready && !tbif.bvalid && !tbif.rvalid && !tbif.trig_out && !tbif.irq)
  else $error("a port is active while the block is in reset");

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.bvalid && !tbif.bready |=> tbif.bvalid && $stable(tbif.bresp))
  else $error("BVALID withdrawn or BRESP changed before BREADY");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.rvalid && !tbif.rready |=>
                   tbif.rvalid && $stable(tbif.rdata) && $stable(tbif.rresp))
  else $error("RVALID withdrawn or read data changed before RREADY");

  a_known_outputs :
  assert property (@(posedge clk) disable iff (in_reset)
                   !$isunknown({tbif.awready, tbif.wready, tbif.arready, tbif.bvalid,
                                tbif.rvalid, tx_en, tx_data, tbif.trig_out, tbif.irq}))
  else $error("an output is unknown");

  a_known_read :
  assert property (@(posedge clk) disable iff (in_reset)
                   tbif.rvalid |-> !$isunknown({tbif.rdata, tbif.rresp}))
  else $error("read data holds unknown bits");

  a_word_needs_enable :
  assert property (@(posedge clk) disable iff (in_reset) (tx_data_nonzero(tx_data, tx_en)) == 0)
  else $error("a nonzero word on an element whose enable is low");

  function automatic int tx_data_nonzero(logic [NCH-1:0][DAC_W-1:0] data, logic [NCH-1:0] en);
    int count;
    count = 0;
    for (int ch = 0; ch < int'(NCH); ch++) if (data[ch] != '0 && !en[ch]) count++;
    return count;
  endfunction

  // TEST
  // The reset starts high and falls a moment after time zero, so that a random
  // start state sees a falling edge.
  initial begin
    npa_txc_tests test;
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "t_txc_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    tbif.rst_n = 1'b1;
    tbif.strobe = 1'b0;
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
    test = new(tbif, name, seed, int'(NCH), int'(DAC_W), int'(WAVE_DEPTH), int'(NWAVE), int'(NLAW),
               int'(CLK_PER_SAMPLE));
    #0.25 tbif.rst_n = 1'b0;
    test.start();
    test.run();
  end

endmodule
