// Formal harness of the register port and the stream outputs with a free AXI4-Lite master.
module npa_top_formal
  import npa_pkg::*;
#(
    parameter int unsigned NCH            = 16,
    parameter int unsigned CLK_PER_SAMPLE = 2,
    parameter int unsigned NBEAM          = 1,
    parameter int unsigned ADC_W          = 10,
    parameter int unsigned DLY_DEPTH      = 256,
    parameter int unsigned NLAW           = 32,
    parameter int unsigned RESP_LAT       = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      adc_strobe_i,
    input logic [NCH-1:0][ADC_W-1:0] adc_data_i,
    input logic [NCH-1:0]            adc_ovr_i,
    input logic                      trig_i,

    input logic [  AxiAw-1:0] s_axil_awaddr_i,
    input logic               s_axil_awvalid_i,
    input logic [  AxiDw-1:0] s_axil_wdata_i,
    input logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input logic               s_axil_wvalid_i,
    input logic               s_axil_bready_i,
    input logic [  AxiAw-1:0] s_axil_araddr_i,
    input logic               s_axil_arvalid_i,
    input logic               s_axil_rready_i,

    input logic m_rec_tready_i,
    input logic m_gate_tready_i
);

  logic [   NCH-1:0] fire;
  logic              trig_out;
  logic              awready;
  logic              wready;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              arready;
  logic [ AxiDw-1:0] rdata;
  logic [       1:0] rresp;
  logic              rvalid;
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
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (s_axil_rready_i),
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

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // AXI4-LITE MASTER RULES
  // A valid stays up with a stable payload until it is taken, and is low in reset.
  logic               aw_wait_q;
  logic               w_wait_q;
  logic               ar_wait_q;
  logic [  AxiAw-1:0] awaddr_q;
  logic [  AxiDw-1:0] wdata_q;
  logic [AxiDw/8-1:0] wstrb_q;
  logic [  AxiAw-1:0] araddr_q;

  always_ff @(posedge clk_i) begin
    aw_wait_q <= rst_ni && s_axil_awvalid_i && !awready;
    w_wait_q  <= rst_ni && s_axil_wvalid_i && !wready;
    ar_wait_q <= rst_ni && s_axil_arvalid_i && !arready;
    awaddr_q  <= s_axil_awaddr_i;
    wdata_q   <= s_axil_wdata_i;
    wstrb_q   <= s_axil_wstrb_i;
    araddr_q  <= s_axil_araddr_i;
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!s_axil_awvalid_i && !s_axil_wvalid_i && !s_axil_arvalid_i);
    end else begin
      if (aw_wait_q) assume (s_axil_awvalid_i && s_axil_awaddr_i == awaddr_q);
      if (w_wait_q)
        assume (s_axil_wvalid_i && s_axil_wdata_i == wdata_q && s_axil_wstrb_i == wstrb_q);
      if (ar_wait_q) assume (s_axil_arvalid_i && s_axil_araddr_i == araddr_q);
    end
  end

  // CHECKER
  npa_axil_check #(
      .RESP_LAT(RESP_LAT)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(awready),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (s_axil_rready_i)
  );

  npa_axis_check u_rec_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tdata_i (rec_tdata),
      .tuser_i (rec_tuser),
      .tlast_i (rec_tlast),
      .tvalid_i(rec_tvalid),
      .tready_i(m_rec_tready_i)
  );

  npa_axis_check u_gate_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tdata_i (gate_tdata),
      .tuser_i (gate_tuser),
      .tlast_i (gate_tlast),
      .tvalid_i(gate_tvalid),
      .tready_i(m_gate_tready_i)
  );

endmodule
