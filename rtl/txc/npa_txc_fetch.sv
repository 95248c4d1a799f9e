// Reads the law of the next entry row by row and loads every element's next-shot registers.
`include "npa_assert.svh"

module npa_txc_fetch
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NWAVE = 8,
    parameter int unsigned NLAW  = 256,

    localparam int unsigned Groups = NCH / 4,
    localparam int unsigned GroupW = $clog2(Groups),
    localparam int unsigned LawW   = $clog2(NLAW),
    localparam int unsigned AddrW  = $clog2(NLAW / 2 * Groups)
) (
    input logic clk_i,
    input logic rst_ni,

    // ENTRY
    input  logic                  start_i,
    input  logic      [ LawW-1:0] entry_law_i,
    input  logic      [      3:0] entry_select_i,
    input  logic      [      1:0] bank_allow_i,
    input  txc_desc_t [NWAVE-1:0] desc_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  skip_o,

    // LAW MEMORY
    output logic                       fetch_req_o,
    output logic                       fetch_bank_o,
    output logic           [AddrW-1:0] fetch_addr_o,
    input  logic                       fetch_rvalid_i,
    input  txc_law_entry_t [      3:0] fetch_rdata_i,

    // LOAD BUS
    output logic                   load_valid_o,
    output logic      [GroupW-1:0] load_group_o,
    output txc_load_t [       3:0] load_o
);

  localparam int unsigned SelW = $clog2(NWAVE);
  localparam int unsigned DoneLag = 2;  // last load to done_o, for one register stage in the top

  // START
  logic             bank;
  logic             allowed;
  logic [AddrW-1:0] base;

  assign bank    = entry_law_i[LawW-1];
  assign allowed = bank_allow_i[bank];
  assign base    = AddrW'(entry_law_i[LawW-2:0]) * AddrW'(Groups);

  // READS
  logic              busy_q;
  logic              skip_q;
  logic              reading_q;
  logic              bank_q;
  logic [ AddrW-1:0] addr_q;
  logic [GroupW-1:0] read_group_q;
  logic [       3:0] select_q;
  logic              last_read;

  assign last_read = reading_q && (read_group_q == GroupW'(Groups - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      skip_q       <= 1'b0;
      reading_q    <= 1'b0;
      bank_q       <= 1'b0;
      addr_q       <= '0;
      read_group_q <= '0;
      select_q     <= '0;
    end else if (start_i) begin
      busy_q       <= 1'b1;
      skip_q       <= !allowed;
      reading_q    <= allowed;
      bank_q       <= bank;
      addr_q       <= base;
      read_group_q <= '0;
      select_q     <= entry_select_i;
    end else begin
      if (skip_q || done_o) begin
        busy_q <= 1'b0;
      end
      skip_q <= 1'b0;
      if (reading_q) begin
        addr_q       <= addr_q + AddrW'(1);
        read_group_q <= read_group_q + GroupW'(1);
      end
      if (last_read) begin
        reading_q <= 1'b0;
      end
    end
  end

  assign fetch_req_o  = reading_q;
  assign fetch_bank_o = bank_q;
  assign fetch_addr_o = addr_q;

  // ROW REGISTER
  logic                        row_valid_q;
  logic                        row_last_q;
  logic           [GroupW-1:0] ret_group_q;
  logic                        ret_last_q;
  logic           [GroupW-1:0] row_group_q;
  txc_law_entry_t [       3:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_last_q  <= 1'b0;
      ret_last_q  <= 1'b0;
      ret_group_q <= '0;
      row_group_q <= '0;
    end else begin
      ret_last_q  <= last_read;
      row_valid_q <= fetch_rvalid_i;
      row_last_q  <= fetch_rvalid_i && ret_last_q;
      if (reading_q) begin
        ret_group_q <= read_group_q;
      end
      if (fetch_rvalid_i) begin
        row_group_q <= ret_group_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_rvalid_i) begin
      row_q <= fetch_rdata_i;
    end
  end

  // RESOLVE
  // Each element's waveform index is XORed with the entry's select and masked to NWAVE, and
  // its descriptor is looked up in the active set.
  logic                    load_valid_q;
  logic                    load_last_q;
  logic      [ GroupW-1:0] load_group_q;
  txc_load_t [        3:0] load_q;
  logic      [DoneLag-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_last_q  <= 1'b0;
      load_group_q <= '0;
      done_q       <= '0;
    end else begin
      load_valid_q <= row_valid_q;
      load_last_q  <= row_last_q;
      done_q       <= {done_q[DoneLag-2:0], load_last_q};
      if (row_valid_q) begin
        load_group_q <= row_group_q;
      end
    end
  end

  logic [TxcWaveIdxW-1:0] wave[4];

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      wave[slot] = row_q[slot].wave ^ select_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      for (int slot = 0; slot < 4; slot++) begin
        load_q[slot].delay  <= row_q[slot].delay;
        load_q[slot].weight <= row_q[slot].weight;
        load_q[slot].desc   <= desc_i[wave[slot][SelW-1:0]];
      end
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_group_o = load_group_q;
  assign load_o       = load_q;
  assign busy_o       = busy_q;
  assign done_o       = done_q[DoneLag-1];
  assign skip_o       = skip_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(
      fetch_param_a,
      NCH % 4 == 0 && NCH >= 16 && NWAVE >= 2 && (NWAVE & (NWAVE - 1)) == 0 && NLAW >= 32 && (NLAW & (NLAW - 1)) == 0)
  `NPA_ASSERT(fetch_start_idle_a, start_i |-> !busy_q)
  `NPA_ASSERT(fetch_return_a, $past(fetch_req_o) == fetch_rvalid_i)
  `NPA_ASSERT(fetch_desc_stable_a, busy_q && $past(busy_q) |-> $stable(desc_i))
  `NPA_ASSERT_KNOWN(fetch_out_known_a, {busy_o, done_o, skip_o, load_valid_o})

endmodule
