// AXI4-Lite slave front end that hands one transaction at a time to the register file.
`include "npa_assert.svh"

module npa_regs_axi
  import npa_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-LITE SLAVE
    input  logic [  AxiAw-1:0] s_axil_awaddr_i,
    input  logic               s_axil_awvalid_i,
    output logic               s_axil_awready_o,
    input  logic [  AxiDw-1:0] s_axil_wdata_i,
    input  logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input  logic               s_axil_wvalid_i,
    output logic               s_axil_wready_o,
    output logic [        1:0] s_axil_bresp_o,
    output logic               s_axil_bvalid_o,
    input  logic               s_axil_bready_i,
    input  logic [  AxiAw-1:0] s_axil_araddr_i,
    input  logic               s_axil_arvalid_i,
    output logic               s_axil_arready_o,
    output logic [  AxiDw-1:0] s_axil_rdata_o,
    output logic [        1:0] s_axil_rresp_o,
    output logic               s_axil_rvalid_o,
    input  logic               s_axil_rready_i,

    // REQUEST TO THE REGISTER FILE
    output logic               req_valid_o,   // one cycle per transaction
    output logic               req_write_o,
    output logic [  AxiAw-1:0] req_addr_o,
    output logic [  AxiDw-1:0] req_wdata_o,
    output logic [AxiDw/8-1:0] req_wstrb_o,
    input  logic               resp_valid_i,
    input  logic               resp_err_i,
    input  logic [  AxiDw-1:0] resp_rdata_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [1:0] {
    AxiIdle,
    AxiExec,
    AxiResp
  } axi_state_e;

  axi_state_e               state_q;
  axi_state_e               state_d;
  logic                     aw_have_q;
  logic                     aw_have_d;
  logic                     w_have_q;
  logic                     w_have_d;
  logic                     ar_have_q;
  logic                     ar_have_d;
  logic       [  AxiAw-1:0] awaddr_q;
  logic       [  AxiAw-1:0] araddr_q;
  logic       [  AxiDw-1:0] wdata_q;
  logic       [AxiDw/8-1:0] wstrb_q;
  logic                     write_q;
  logic                     write_d;
  logic                     req_valid_q;
  logic                     req_valid_d;
  logic                     bvalid_q;
  logic                     bvalid_d;
  logic                     rvalid_q;
  logic                     rvalid_d;
  logic       [        1:0] resp_q;
  logic       [        1:0] resp_d;
  logic       [  AxiDw-1:0] rdata_q;
  logic       [  AxiDw-1:0] rdata_d;

  logic                     aw_hs;
  logic                     w_hs;
  logic                     ar_hs;
  logic                     write_held;
  logic                     read_next;

  // READY
  // The readies are gated by the reset so that they are low during reset and high in the
  // first cycle after it, which a reset flop could not do. No ready looks at a valid of the
  // same cycle, so a read and a write can both be taken in one cycle. The write is then
  // served first, and the read waits in ar_have_q.
  assign write_held = aw_have_q || w_have_q;
  assign read_next = ar_have_q && !write_held;
  assign s_axil_awready_o = rst_ni && state_q == AxiIdle && !aw_have_q && !read_next;
  assign s_axil_wready_o = rst_ni && state_q == AxiIdle && !w_have_q && !read_next;
  assign s_axil_arready_o = rst_ni && state_q == AxiIdle && !ar_have_q && !write_held;

  assign aw_hs = s_axil_awvalid_i && s_axil_awready_o;
  assign w_hs = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_hs = s_axil_arvalid_i && s_axil_arready_o;

  // TRANSACTION STATE
  always_comb begin
    state_d     = state_q;
    aw_have_d   = aw_have_q || aw_hs;
    w_have_d    = w_have_q || w_hs;
    ar_have_d   = ar_have_q || ar_hs;
    write_d     = write_q;
    req_valid_d = 1'b0;
    bvalid_d    = bvalid_q;
    rvalid_d    = rvalid_q;
    resp_d      = resp_q;
    rdata_d     = rdata_q;

    case (state_q)
      AxiIdle: begin
        if (aw_have_d && w_have_d) begin
          state_d     = AxiExec;
          write_d     = 1'b1;
          req_valid_d = 1'b1;
        end else if (ar_have_d && !aw_have_d && !w_have_d) begin
          state_d     = AxiExec;
          write_d     = 1'b0;
          req_valid_d = 1'b1;
          ar_have_d   = 1'b0;
        end
      end

      AxiExec: begin
        if (resp_valid_i) begin
          state_d = AxiResp;
          resp_d  = resp_err_i ? RespSlvErr : RespOkay;
          if (write_q) begin
            bvalid_d  = 1'b1;
            aw_have_d = 1'b0;
            w_have_d  = 1'b0;
          end else begin
            rvalid_d = 1'b1;
            rdata_d  = resp_err_i ? '0 : resp_rdata_i;
          end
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
      state_q     <= AxiIdle;
      aw_have_q   <= 1'b0;
      w_have_q    <= 1'b0;
      ar_have_q   <= 1'b0;
      write_q     <= 1'b0;
      req_valid_q <= 1'b0;
      bvalid_q    <= 1'b0;
      rvalid_q    <= 1'b0;
      resp_q      <= RespOkay;
      rdata_q     <= '0;
    end else begin
      state_q     <= state_d;
      aw_have_q   <= aw_have_d;
      w_have_q    <= w_have_d;
      ar_have_q   <= ar_have_d;
      write_q     <= write_d;
      req_valid_q <= req_valid_d;
      bvalid_q    <= bvalid_d;
      rvalid_q    <= rvalid_d;
      resp_q      <= resp_d;
      rdata_q     <= rdata_d;
    end
  end

  // ADDRESS AND DATA CAPTURE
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
  assign req_valid_o     = req_valid_q;
  assign req_write_o     = write_q;
  assign req_addr_o      = write_q ? awaddr_q : araddr_q;
  assign req_wdata_o     = wdata_q;
  assign req_wstrb_o     = wstrb_q;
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
  `NPA_ASSERT(resp_in_exec_a, resp_valid_i |-> state_q == AxiExec)
  `NPA_ASSERT(req_from_idle_a, req_valid_o |-> state_q == AxiExec && $past(state_q) == AxiIdle)
  `NPA_ASSERT(read_waits_write_a, ar_have_q && state_q != AxiIdle |-> write_q)
  `NPA_ASSERT(one_read_a, ar_hs |-> !ar_have_q)
  `NPA_ASSERT_KNOWN(bvalid_known_a, s_axil_bvalid_o)
  `NPA_ASSERT_KNOWN(rvalid_known_a, s_axil_rvalid_o)
  `NPA_ASSERT_KNOWN(ready_known_a, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o})
  `NPA_COVER(write_then_read_c, aw_have_q && !w_have_q && s_axil_arvalid_i)
  `NPA_COVER(w_before_aw_c, w_have_q && !aw_have_q)
  `NPA_COVER(read_with_write_c, ar_hs && aw_hs && w_hs)
  `NPA_COVER(read_behind_held_b_c, ar_have_q && bvalid_q && !s_axil_bready_i)

endmodule
