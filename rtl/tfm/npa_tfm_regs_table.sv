// Shadow and active copies of one settings table, held in flops.
`include "npa_assert.svh"

module npa_tfm_regs_table #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned WIDTH = 10,
    parameter logic [ENTRIES-1:0][WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          write_i,
    input  logic [        7:0]            index_i,
    input  logic [  WIDTH-1:0]            wdata_i,
    input  logic                          commit_i,
    output logic [ENTRIES-1:0][WIDTH-1:0] shadow_o,
    output logic [ENTRIES-1:0][WIDTH-1:0] active_o
);

  logic [ENTRIES-1:0][WIDTH-1:0] shadow_q;
  logic [ENTRIES-1:0][WIDTH-1:0] active_q;

  // SHADOW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= RESET_VALUE;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (write_i && index_i == 8'(entry)) begin
          shadow_q[entry] <= wdata_i;
        end
      end
    end
  end

  // ACTIVE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= RESET_VALUE;
    end else if (commit_i) begin
      active_q <= shadow_q;
    end
  end

  assign shadow_o = shadow_q;
  assign active_o = active_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_entries_param, ENTRIES >= 1)
  `NPA_ASSERT(write_in_range_a, write_i |-> 32'(index_i) < ENTRIES)
  `NPA_ASSERT_KNOWN(active_known_a, active_o)

endmodule
