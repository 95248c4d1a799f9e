// Testbench view of the block ports, sized for the largest build.
interface npa_tb_if
  import npa_pkg::*;
(
    input logic clk
);
  logic                     rst_n;

  logic                     adc_strobe;
  logic [ MaxNch-1:0][15:0] adc_data;  // sign-extended, the block takes the low ADC_W bits
  logic [ MaxNch-1:0]       adc_ovr;
  logic [ MaxNch-1:0]       fire;
  logic                     trig_in;
  logic                     trig_out;

  logic [  AxiAw-1:0]       awaddr;
  logic                     awvalid;
  logic                     awready;
  logic [  AxiDw-1:0]       wdata;
  logic [AxiDw/8-1:0]       wstrb;
  logic                     wvalid;
  logic                     wready;
  logic [        1:0]       bresp;
  logic                     bvalid;
  logic                     bready;
  logic [  AxiAw-1:0]       araddr;
  logic                     arvalid;
  logic                     arready;
  logic [  AxiDw-1:0]       rdata;
  logic [        1:0]       rresp;
  logic                     rvalid;
  logic                     rready;

  logic [ AxisDw-1:0]       rec_tdata;
  logic [ TuserW-1:0]       rec_tuser;
  logic                     rec_tlast;
  logic                     rec_tvalid;
  logic                     rec_tready;
  logic [ AxisDw-1:0]       gate_tdata;
  logic [ TuserW-1:0]       gate_tuser;
  logic                     gate_tlast;
  logic                     gate_tvalid;
  logic                     gate_tready;

  logic                     irq;
endinterface
