// AXI4-Lite register slave, one transaction at a time, shared by the companion blocks.
`include "npa_assert.svh"

module npa_axil_slave #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // AXI4-LITE SLAVE
    input  logic [  ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                s_axil_awvalid_i,
    output logic                s_axil_awready_o,
    input  logic [  DATA_W-1:0] s_axil_wdata_i,
    input  logic [DATA_W/8-1:0] s_axil_wstrb_i,
    input  logic                s_axil_wvalid_i,
    output logic                s_axil_wready_o,
    output logic [         1:0] s_axil_bresp_o,
    output logic                s_axil_bvalid_o,
    input  logic                s_axil_bready_i,
    input  logic [  ADDR_W-1:0] s_axil_araddr_i,
    input  logic                s_axil_arvalid_i,
    output logic                s_axil_arready_o,
    output logic [  DATA_W-1:0] s_axil_rdata_o,
    output logic [         1:0] s_axil_rresp_o,
    output logic                s_axil_rvalid_o,
    input  logic                s_axil_rready_i,

    // REQUEST TO THE REGISTER FILE
    output logic                req_valid_o,  // one cycle per transaction
    output logic                req_write_o,
    output logic [  ADDR_W-1:0] req_addr_o,
    output logic [  DATA_W-1:0] req_wdata_o,
    output logic [DATA_W/8-1:0] req_wstrb_o,
    input  logic                resp_err_i,   // same cycle as the request
    input  logic [  DATA_W-1:0] resp_rdata_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [1:0] {
    AxiIdle,
    AxiExec,
    AxiResp
  } axi_state_e;

  axi_state_e                state_q;
  axi_state_e                state_d;
  logic                      aw_have_q;
  logic                      aw_have_d;
  logic                      w_have_q;
  logic                      w_have_d;
  logic                      ar_have_q;
  logic                      ar_have_d;
  logic                      write_q;
  logic                      write_d;
  logic                      bvalid_q;
  logic                      bvalid_d;
  logic                      rvalid_q;
  logic                      rvalid_d;
  logic       [         1:0] resp_q;
  logic       [         1:0] resp_d;
  logic       [  DATA_W-1:0] rdata_q;
  logic       [  DATA_W-1:0] rdata_d;
  logic       [  ADDR_W-1:0] awaddr_q;
  logic       [  ADDR_W-1:0] araddr_q;
  logic       [  DATA_W-1:0] wdata_q;
  logic       [DATA_W/8-1:0] wstrb_q;

  logic                      aw_hs;
  logic                      w_hs;
  logic                      ar_hs;
  logic                      idle;

  // READY
  // Every ready is a function of flops only. The internal reset gates them, so they are
  // low in reset and high in the first cycle after it. A half-taken write closes AR, and a
  // read owed after a write closes AW and W, so neither side can starve the other.
  assign idle = rst_ni && state_q == AxiIdle;
  assign s_axil_awready_o = idle && !aw_have_q && !ar_have_q;
  assign s_axil_wready_o = idle && !w_have_q && !ar_have_q;
  assign s_axil_arready_o = idle && !ar_have_q && !aw_have_q && !w_have_q;

  assign aw_hs = s_axil_awvalid_i && s_axil_awready_o;
  assign w_hs = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_hs = s_axil_arvalid_i && s_axil_arready_o;

  // TRANSACTION STATE
  always_comb begin
    state_d   = state_q;
    aw_have_d = aw_have_q || aw_hs;
    w_have_d  = w_have_q || w_hs;
    ar_have_d = ar_have_q || ar_hs;
    write_d   = write_q;
    bvalid_d  = bvalid_q;
    rvalid_d  = rvalid_q;
    resp_d    = resp_q;
    rdata_d   = rdata_q;

    case (state_q)
      AxiIdle: begin
        if (aw_have_d && w_have_d) begin
          state_d   = AxiExec;
          write_d   = 1'b1;
          aw_have_d = 1'b0;
          w_have_d  = 1'b0;
        end else if (ar_have_d) begin
          state_d   = AxiExec;
          write_d   = 1'b0;
          ar_have_d = 1'b0;
        end
      end

      AxiExec: begin
        state_d = AxiResp;
        resp_d  = resp_err_i ? RespSlvErr : RespOkay;
        if (write_q) begin
          bvalid_d = 1'b1;
        end else begin
          rvalid_d = 1'b1;
          rdata_d  = resp_err_i ? '0 : resp_rdata_i;
        end
      end

      AxiResp: begin
        if ((bvalid_q && s_axil_bready_i) || (rvalid_q && s_axil_rready_i)) begin
          state_d  = AxiIdle;
          bvalid_d = 1'b0;
          rvalid_d = 1'b0;
        end
      end

      default: state_d = AxiIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= AxiIdle;
      aw_have_q <= 1'b0;
      w_have_q  <= 1'b0;
      ar_have_q <= 1'b0;
      write_q   <= 1'b0;
      bvalid_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      resp_q    <= RespOkay;
      rdata_q   <= '0;
    end else begin
      state_q   <= state_d;
      aw_have_q <= aw_have_d;
      w_have_q  <= w_have_d;
      ar_have_q <= ar_have_d;
      write_q   <= write_d;
      bvalid_q  <= bvalid_d;
      rvalid_q  <= rvalid_d;
      resp_q    <= resp_d;
      rdata_q   <= rdata_d;
    end
  end

  // ADDRESS AND DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaddr_q <= '0;
      araddr_q <= '0;
      wdata_q  <= '0;
      wstrb_q  <= '0;
    end else begin
      if (aw_hs) begin
        awaddr_q <= s_axil_awaddr_i;
      end
      if (ar_hs) begin
        araddr_q <= s_axil_araddr_i;
      end
      if (w_hs) begin
        wdata_q <= s_axil_wdata_i;
        wstrb_q <= s_axil_wstrb_i;
      end
    end
  end

  // OUTPUTS
  assign req_valid_o   = state_q == AxiExec;
  assign req_write_o   = write_q;
  assign req_addr_o    = write_q ? awaddr_q : araddr_q;
  assign req_wdata_o   = wdata_q;
  assign req_wstrb_o   = wstrb_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = resp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = resp_q;
  assign s_axil_rdata_o  = rdata_q;

  // ASSERTIONS
  `NPA_ASSERT(b_hold_a, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                        (s_axil_bresp_o))
  `NPA_ASSERT(r_hold_a, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                        (s_axil_rdata_o) && $stable(s_axil_rresp_o))
  `NPA_ASSERT(one_response_a, !(s_axil_bvalid_o && s_axil_rvalid_o))
  `NPA_ASSERT(exec_one_cycle_a, req_valid_o |=> state_q == AxiResp)
  `NPA_ASSERT(read_not_with_half_write_a, ar_hs |-> !aw_have_q && !w_have_q)
  `NPA_ASSERT_KNOWN(bvalid_known_a, s_axil_bvalid_o)
  `NPA_ASSERT_KNOWN(rvalid_known_a, s_axil_rvalid_o)
  `NPA_ASSERT_KNOWN(ready_known_a, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o})
  `NPA_COVER(read_owed_c, ar_have_q && state_q == AxiIdle)
  `NPA_COVER(w_before_aw_c, w_have_q && !aw_have_q)

endmodule
