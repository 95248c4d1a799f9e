// Testbench view of the coded transmit beamformer ports, sized for the largest build.
`timescale 1ns / 1ps
interface npa_txc_tb_if (
    input logic clk
);
  localparam int MaxNch = 128;

  logic                    rst_n;

  logic                    strobe;
  logic [MaxNch-1:0][13:0] tx_data;  // sign-extended from DAC_W bits
  logic [MaxNch-1:0]       tx_en;
  logic                    trig_in;
  logic                    trig_out;

  logic [11:0]             awaddr;
  logic                    awvalid;
  logic                    awready;
  logic [31:0]             wdata;
  logic [3:0]              wstrb;
  logic                    wvalid;
  logic                    wready;
  logic [1:0]              bresp;
  logic                    bvalid;
  logic                    bready;
  logic [11:0]             araddr;
  logic                    arvalid;
  logic                    arready;
  logic [31:0]             rdata;
  logic [1:0]              rresp;
  logic                    rvalid;
  logic                    rready;

  logic                    irq;

  // Rising edges since rst_n was last seen high, saturated at 3
  int                      reset_edges;
endinterface
