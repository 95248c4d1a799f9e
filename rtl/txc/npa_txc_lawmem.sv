// Law memory in two banks of four element entries a row, shared by the fetch and the registers.
`include "npa_assert.svh"

module npa_txc_lawmem
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH  = 64,
    parameter int unsigned NLAW = 256,

    localparam int unsigned BankRows = NLAW / 2 * (NCH / 4),
    localparam int unsigned AddrW    = $clog2(BankRows)
) (
    input logic clk_i,
    input logic rst_ni,

    // FETCH PORT
    input  logic                       fetch_req_i,
    input  logic                       fetch_bank_i,
    input  logic           [AddrW-1:0] fetch_addr_i,
    output logic                       fetch_rvalid_o,
    output txc_law_entry_t [      3:0] fetch_rdata_o,

    // REGISTER PORT
    input  logic                       reg_req_i,
    input  logic                       reg_we_i,
    input  logic                       reg_bank_i,
    input  logic           [AddrW-1:0] reg_addr_i,
    input  txc_law_entry_t [      3:0] reg_wdata_i,
    output logic                       reg_gnt_o,
    output logic                       reg_rvalid_o,
    output txc_law_entry_t [      3:0] reg_rdata_o
);

  localparam int unsigned RowBits = 4 * $bits(txc_law_entry_t);

  // ARBITRATION
  // The fetch always wins the bank it reads, so its read latency never varies.
  logic reg_blocked;
  logic reg_go;

  assign reg_blocked = fetch_req_i && (fetch_bank_i == reg_bank_i);
  assign reg_go      = reg_req_i && !reg_blocked;
  assign reg_gnt_o   = reg_go;

  // BANKS
  logic [RowBits-1:0] bank_rdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic             fetch_hit;
    logic             reg_hit;
    logic             ce;
    logic             we;
    logic [AddrW-1:0] addr;

    assign fetch_hit = fetch_req_i && (fetch_bank_i == 1'(bank));
    assign reg_hit   = reg_go && (reg_bank_i == 1'(bank));
    assign ce        = fetch_hit || reg_hit;
    assign we        = !fetch_hit && reg_hit && reg_we_i;
    assign addr      = fetch_hit ? fetch_addr_i : reg_addr_i;

    npa_ram_1rw #(
        .WIDTH(RowBits),
        .DEPTH(BankRows)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ce),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(reg_wdata_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  // READ RETURN
  logic fetch_rvalid_q;
  logic fetch_bank_q;
  logic reg_rvalid_q;
  logic reg_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_rvalid_q <= 1'b0;
      fetch_bank_q   <= 1'b0;
      reg_rvalid_q   <= 1'b0;
      reg_bank_q     <= 1'b0;
    end else begin
      fetch_rvalid_q <= fetch_req_i;
      reg_rvalid_q   <= reg_go && !reg_we_i;
      if (fetch_req_i) begin
        fetch_bank_q <= fetch_bank_i;
      end
      if (reg_go && !reg_we_i) begin
        reg_bank_q <= reg_bank_i;
      end
    end
  end

  assign fetch_rvalid_o = fetch_rvalid_q;
  assign fetch_rdata_o  = bank_rdata[fetch_bank_q];
  assign reg_rvalid_o   = reg_rvalid_q;
  assign reg_rdata_o    = bank_rdata[reg_bank_q];

  // ASSERTIONS
  `NPA_ASSERT_INIT(lawmem_param_a, NCH % 4 == 0 && NLAW >= 32 && (NLAW & (NLAW - 1)) == 0)
  `NPA_ASSERT(lawmem_fetch_addr_a, fetch_req_i |-> 32'(fetch_addr_i) < BankRows)
  `NPA_ASSERT(lawmem_reg_addr_a, reg_req_i |-> 32'(reg_addr_i) < BankRows)
  `NPA_ASSERT_KNOWN(lawmem_valid_known_a, {fetch_rvalid_o, reg_rvalid_o, reg_gnt_o})

endmodule
