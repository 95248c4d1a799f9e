// Register slave checker for one register file access per AXI4-Lite transaction.
`include "npa_assert.svh"

module npa_tfm_regs_req_check (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_o,
    input logic s_axil_bvalid_o,
    input logic s_axil_bready_i,
    input logic s_axil_rvalid_o,
    input logic s_axil_rready_i
);

  // ACCESS IN PROGRESS
  // Set by the access to the register file, cleared when its response is taken.
  logic open_q;
  logic resp_valid;
  logic resp_take;

  assign resp_valid = s_axil_bvalid_o || s_axil_rvalid_o;
  assign resp_take  = (s_axil_bvalid_o && s_axil_bready_i) || (s_axil_rvalid_o && s_axil_rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (req_valid_o) begin
      open_q <= 1'b1;
    end else if (resp_take) begin
      open_q <= 1'b0;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      regs_req_once : assert (!req_valid_o || !open_q);
      regs_resp_owed : assert (!resp_valid || open_q);
      regs_resp_single : assert (!(s_axil_bvalid_o && s_axil_rvalid_o));
`ifdef NPA_FORMAL_REACH
      regs_reach : assert (!(s_axil_rvalid_o && s_axil_rready_i && open_q));
`endif
    end
  end
`else
  `NPA_ASSERT(regs_req_once, req_valid_o |-> !open_q)
  `NPA_ASSERT(regs_resp_owed, resp_valid |-> open_q)
  `NPA_ASSERT(regs_resp_single, !(s_axil_bvalid_o && s_axil_rvalid_o))
`endif

endmodule
