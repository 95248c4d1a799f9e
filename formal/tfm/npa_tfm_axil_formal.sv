// Formal harness of the TFM register slave with a free master and a free register file.
module npa_tfm_axil_formal
  import npa_tfm_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [  AxiAw-1:0] awaddr_i,
    input logic               awvalid_i,
    input logic [  AxiDw-1:0] wdata_i,
    input logic [AxiDw/8-1:0] wstrb_i,
    input logic               wvalid_i,
    input logic               bready_i,
    input logic [  AxiAw-1:0] araddr_i,
    input logic               arvalid_i,
    input logic               rready_i,
    input logic               resp_err_i,
    input logic [  AxiDw-1:0] resp_rdata_i,
    input logic               swap_i,       // cycle in which the second copy sees other valids
    input logic               awvalid_alt_i,
    input logic               wvalid_alt_i,
    input logic               arvalid_alt_i
);

  // INTERNAL RESET
  // Two flops stand in for the top's reset synchronizer, so the checker's reset age holds.
  logic rst_sync_q;
  logic rst_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_sync_q <= 1'b0;
      rst_n      <= 1'b0;
    end else begin
      rst_sync_q <= 1'b1;
      rst_n      <= rst_sync_q;
    end
  end

  // UNIT
  logic               awready;
  logic               wready;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               arready;
  logic [  AxiDw-1:0] rdata;
  logic [        1:0] rresp;
  logic               rvalid;
  logic               req_valid;
  logic               req_write;
  logic [  AxiAw-1:0] req_addr;
  logic [  AxiDw-1:0] req_wdata;
  logic [AxiDw/8-1:0] req_wstrb;

  npa_axil_slave u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr_i),
      .s_axil_awvalid_i(awvalid_i),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata_i),
      .s_axil_wstrb_i  (wstrb_i),
      .s_axil_wvalid_i (wvalid_i),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready_i),
      .s_axil_araddr_i (araddr_i),
      .s_axil_arvalid_i(arvalid_i),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready_i),
      .req_valid_o     (req_valid),
      .req_write_o     (req_write),
      .req_addr_o      (req_addr),
      .req_wdata_o     (req_wdata),
      .req_wstrb_o     (req_wstrb),
      .resp_err_i      (resp_err_i),
      .resp_rdata_i    (resp_rdata_i)
  );

  npa_axil_check #(
      .RESP_LAT(4)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(awvalid_i),
      .s_axil_awready_o(awready),
      .s_axil_wvalid_i (wvalid_i),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready_i),
      .s_axil_arvalid_i(arvalid_i),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready_i)
  );

  npa_tfm_regs_req_check u_req_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_valid_o    (req_valid),
      .s_axil_bvalid_o(bvalid),
      .s_axil_bready_i(bready_i),
      .s_axil_rvalid_o(rvalid),
      .s_axil_rready_i(rready_i)
  );

  // SECOND COPY
  // The copy sees the same inputs as the unit until the first swap cycle, where its valids
  // are free. Its readies must still match in that cycle, so no ready depends on a valid.
  logic swapped_q;
  logic swap;
  logic awready_alt;
  logic wready_alt;
  logic arready_alt;

  assign swap = swap_i && !swapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swapped_q <= 1'b0;
    end else if (swap) begin
      swapped_q <= 1'b1;
    end
  end

  npa_axil_slave u_alt (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr_i),
      .s_axil_awvalid_i(swap ? awvalid_alt_i : awvalid_i),
      .s_axil_awready_o(awready_alt),
      .s_axil_wdata_i  (wdata_i),
      .s_axil_wstrb_i  (wstrb_i),
      .s_axil_wvalid_i (swap ? wvalid_alt_i : wvalid_i),
      .s_axil_wready_o (wready_alt),
      .s_axil_bresp_o  (),
      .s_axil_bvalid_o (),
      .s_axil_bready_i (bready_i),
      .s_axil_araddr_i (araddr_i),
      .s_axil_arvalid_i(swap ? arvalid_alt_i : arvalid_i),
      .s_axil_arready_o(arready_alt),
      .s_axil_rdata_o  (),
      .s_axil_rresp_o  (),
      .s_axil_rvalid_o (),
      .s_axil_rready_i (rready_i),
      .req_valid_o     (),
      .req_write_o     (),
      .req_addr_o      (),
      .req_wdata_o     (),
      .req_wstrb_o     (),
      .resp_err_i      (resp_err_i),
      .resp_rdata_i    (resp_rdata_i)
  );

  always_comb begin
    if (!swapped_q) begin
      axil_ready_alone : assert ({awready, wready, arready} == {awready_alt, wready_alt, arready_alt});
    end
  end

  // MASTER
  // Each valid stays high with a stable payload until it is taken, and none is driven in reset.
  logic             aw_wait_q;
  logic             w_wait_q;
  logic             ar_wait_q;
  logic [AxiAw-1:0] awaddr_q;
  logic [AxiDw-1:0] wdata_q;
  logic [AxiAw-1:0] araddr_q;
  logic             init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    aw_wait_q <= rst_ni && awvalid_i && !awready;
    w_wait_q  <= rst_ni && wvalid_i && !wready;
    ar_wait_q <= rst_ni && arvalid_i && !arready;
    awaddr_q  <= awaddr_i;
    wdata_q   <= wdata_i;
    araddr_q  <= araddr_i;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (!rst_ni) assume (!awvalid_i && !wvalid_i && !arvalid_i);
    if (aw_wait_q && rst_ni) assume (awvalid_i && awaddr_i == awaddr_q);
    if (w_wait_q && rst_ni) assume (wvalid_i && wdata_i == wdata_q);
    if (ar_wait_q && rst_ni) assume (arvalid_i && araddr_i == araddr_q);
  end

endmodule
