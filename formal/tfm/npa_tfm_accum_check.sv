// Image memory checker for the one-port schedule, the row order and the last-transmit hand-off.
`include "npa_assert.svh"

module npa_tfm_accum_check
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NPIX_MAX = 65536,

    localparam int unsigned RowAddrW = $clog2(NPIX_MAX / BeatPixels)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                proc_start_i,
    input logic                proc_abort_i,
    input logic                in_valid_i,
    input pixel_tag_t          tag_i,
    input logic                out_valid_o,
    input pixel_tag_t          tag_o,
    input logic                done_o,
    input logic                read_req,     // image memory read request
    input logic                write_req,    // image memory write request
    input logic [RowAddrW-1:0] group_row_q   // image memory address
);

  localparam int unsigned CountW = $clog2(NPIX_MAX) + 1;
  localparam int unsigned ReadToWrite = 3;
  localparam int unsigned DoneBound = 8;  // cycles from the grid's last pixel to done

  // SHOT STATE
  logic shot_q;  // from proc_start to done or abort
  logic first_q;
  logic last_q;
  logic ended_q;  // the grid's last pixel was taken
  logic take;

  assign take = shot_q && in_valid_i && !proc_abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shot_q  <= 1'b0;
      first_q <= 1'b0;
      last_q  <= 1'b0;
      ended_q <= 1'b0;
    end else if (proc_start_i) begin
      shot_q  <= 1'b1;
      ended_q <= 1'b0;
    end else if (proc_abort_i || done_o) begin
      shot_q <= 1'b0;
    end else if (take) begin
      first_q <= tag_i.first;
      last_q  <= tag_i.last;
      if (tag_i.grid_end) ended_q <= 1'b1;
    end
  end

  // COUNTS
  logic [  CountW-1:0] taken_q;
  logic [  CountW-1:0] sent_q;
  logic [RowAddrW:0]   reads_q;
  logic [RowAddrW:0]   writes_q;
  logic [         3:0] lag_q;  // cycles since the last pixel, saturating

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q  <= '0;
      sent_q   <= '0;
      reads_q  <= '0;
      writes_q <= '0;
      lag_q    <= '0;
    end else if (proc_start_i) begin
      taken_q  <= '0;
      sent_q   <= '0;
      reads_q  <= '0;
      writes_q <= '0;
      lag_q    <= '0;
    end else begin
      if (take && taken_q != '1) taken_q <= taken_q + 1'b1;
      if (out_valid_o && sent_q != '1) sent_q <= sent_q + 1'b1;
      if (read_req && reads_q != '1) reads_q <= reads_q + 1'b1;
      if (write_req && writes_q != '1) writes_q <= writes_q + 1'b1;
      if (shot_q && ended_q && lag_q != '1) lag_q <= lag_q + 1'b1;
    end
  end

  // READS IN FLIGHT
  logic [ReadToWrite-1:0] read_line_q;
  logic [   RowAddrW-1:0] read_row_q [ReadToWrite];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_line_q <= '0;
      for (int stage = 0; stage < ReadToWrite; stage++) read_row_q[stage] <= '0;
    end else begin
      read_line_q <= {read_line_q[ReadToWrite-2:0], read_req};
      read_row_q[0] <= group_row_q;
      for (int stage = 1; stage < ReadToWrite; stage++) read_row_q[stage] <= read_row_q[stage-1];
    end
  end

  // PROPERTIES
  logic read_before;
  logic write_owed;
  logic accounted;
  logic pending_ok;
  logic end_tag_ok;

  assign read_before = read_line_q[ReadToWrite-1] && read_row_q[ReadToWrite-1] == group_row_q;
  assign write_owed  = read_line_q[ReadToWrite-1] && shot_q && !last_q && !proc_abort_i;
  assign accounted   = last_q ? sent_q == taken_q
      : {writes_q, 2'b00} == (RowAddrW + 3)'(taken_q);
  assign pending_ok  = !last_q || (sent_q <= taken_q && taken_q - sent_q <= CountW'(2 * BeatPixels));
  assign end_tag_ok  = tag_o.grid_end == (ended_q && sent_q + 1'b1 == taken_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      accum_one_request : assert (!(read_req && write_req));
      accum_read_first : assert (!read_req || (shot_q && !first_q));
      accum_write_last : assert (!write_req || (shot_q && !last_q));
      accum_write_read : assert (!write_req || first_q || read_before);
      accum_read_write : assert (!write_owed || write_req);
      accum_write_row : assert (!write_req || (RowAddrW + 1)'(group_row_q) == writes_q);
      accum_read_row : assert (!read_req || (RowAddrW + 1)'(group_row_q) == reads_q);
      accum_out_shot : assert (!out_valid_o || (shot_q && last_q));
      accum_out_pending : assert (!shot_q || pending_ok);
      accum_out_end : assert (!out_valid_o || end_tag_ok);
      accum_done_shot : assert (!done_o || (shot_q && ended_q && accounted));
      accum_done_bound : assert (lag_q <= 4'(DoneBound));
`ifdef NPA_FORMAL_REACH
      accum_reach : assert (!(done_o && last_q && taken_q > CountW'(BeatPixels)));
`endif
    end
  end
`else
  `NPA_ASSERT(accum_one_request, !(read_req && write_req))
  `NPA_ASSERT(accum_read_first, read_req |-> shot_q && !first_q)
  `NPA_ASSERT(accum_write_last, write_req |-> shot_q && !last_q)
  `NPA_ASSERT(accum_write_read, write_req |-> first_q || read_before)
  `NPA_ASSERT(accum_read_write, write_owed |-> write_req)
  `NPA_ASSERT(accum_write_row, write_req |-> (RowAddrW + 1)'(group_row_q) == writes_q)
  `NPA_ASSERT(accum_read_row, read_req |-> (RowAddrW + 1)'(group_row_q) == reads_q)
  `NPA_ASSERT(accum_out_shot, out_valid_o |-> shot_q && last_q)
  `NPA_ASSERT(accum_out_pending, shot_q |-> pending_ok)
  `NPA_ASSERT(accum_out_end, out_valid_o |-> end_tag_ok)
  `NPA_ASSERT(accum_done_shot, done_o |-> shot_q && ended_q && accounted)
  `NPA_ASSERT(accum_done_bound, lag_q <= 4'(DoneBound))
`endif

endmodule
