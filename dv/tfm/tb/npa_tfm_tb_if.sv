// Testbench view of the TFM engine ports, sized for the largest build.
`timescale 1ns / 1ps
interface npa_tfm_tb_if (
    input logic clk
);
  localparam int MaxNch = 128;

  logic                   rst_n;

  logic                   adc_strobe;
  logic [MaxNch-1:0][15:0] adc_data;  // the block takes the low ADC_W bits
  logic [MaxNch-1:0]      adc_ovr;
  logic [MaxNch-1:0]      fire;
  logic                   trig_in;
  logic                   trig_out;

  logic [11:0]            awaddr;
  logic                   awvalid;
  logic                   awready;
  logic [31:0]            wdata;
  logic [3:0]             wstrb;
  logic                   wvalid;
  logic                   wready;
  logic [1:0]             bresp;
  logic                   bvalid;
  logic                   bready;
  logic [11:0]            araddr;
  logic                   arvalid;
  logic                   arready;
  logic [31:0]            rdata;
  logic [1:0]             rresp;
  logic                   rvalid;
  logic                   rready;

  logic [63:0]            img_tdata;
  logic [3:0]             img_tuser;
  logic                   img_tlast;
  logic                   img_tvalid;
  logic                   img_tready;

  logic                   irq;

  // Cycles since rst_n was last seen high at a rising edge, saturated. The
  // block accepts a transfer from the third edge on, the first cycle after its
  // synchronized reset ends.
  int                     reset_edges;
endinterface
