// Image memory of complex pixel sums with a read-add-write of each four-pixel row.
`include "npa_assert.svh"

module npa_tfm_accum
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH      = 64,
    parameter int unsigned NPIX_MAX = 65536,

    localparam int unsigned TreeW = tree_width(NCH),
    localparam int unsigned AccW  = acc_width(NCH)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   proc_start_i,
    input  logic                   proc_abort_i,
    input  logic                   in_valid_i,
    input  logic       [TreeW-1:0] in_i_i,
    input  logic       [TreeW-1:0] in_q_i,
    input  pixel_tag_t             tag_i,
    output logic                   out_valid_o,
    output logic       [ AccW-1:0] out_i_o,
    output logic       [ AccW-1:0] out_q_o,
    output pixel_tag_t             tag_o,
    output logic                   done_o
);

  localparam int unsigned Rows = NPIX_MAX / BeatPixels;
  localparam int unsigned RowAddrW = $clog2(Rows);
  localparam int unsigned PixelBits = 2 * AccW;
  localparam int unsigned MemW = BeatPixels * PixelBits;
  localparam int unsigned SlotW = $clog2(BeatPixels);
  localparam int unsigned Held = BeatPixels - 1;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(BeatPixels - 1);

  // SHOT WINDOW
  // Pixels still in flight after an abort are dropped until the next start.
  logic running_q;
  logic dropping_q;
  logic take;

  assign take = in_valid_i && !dropping_q && !proc_abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      dropping_q <= 1'b0;
    end else if (proc_start_i) begin
      running_q  <= 1'b1;
      dropping_q <= 1'b0;
    end else if (proc_abort_i) begin
      running_q  <= 1'b0;
      dropping_q <= 1'b1;
    end else if (done_o) begin
      running_q <= 1'b0;
    end
  end

  // GROUP POSITION
  logic [   SlotW-1:0] slot_q;
  logic [RowAddrW-1:0] next_row_q;
  logic [RowAddrW-1:0] group_row_q;
  logic [RowAddrW-1:0] this_row;
  logic                group_first_q;
  logic                group_last_q;
  logic                group_start;
  logic                group_end;

  assign group_start = take && slot_q == '0;
  assign group_end   = take && slot_q == LastSlot;
  assign this_row    = tag_i.grid_start ? '0 : next_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      next_row_q    <= '0;
      group_row_q   <= '0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else if (proc_abort_i) begin
      slot_q <= '0;
    end else if (take) begin
      slot_q <= slot_q + 1'b1;
      if (group_start) begin
        group_row_q   <= this_row;
        next_row_q    <= this_row + 1'b1;
        group_first_q <= tag_i.first;
        group_last_q  <= tag_i.last;
      end
    end
  end

  // HELD PIXELS
  logic signed [TreeW-1:0] held_i_q  [Held];
  logic signed [TreeW-1:0] held_q_q  [Held];
  pixel_tag_t              held_tag_q[BeatPixels];

  always_ff @(posedge clk_i) begin
    if (take) begin
      held_tag_q[slot_q] <= tag_i;
      if (slot_q != LastSlot) begin
        held_i_q[slot_q] <= $signed(in_i_i);
        held_q_q[slot_q] <= $signed(in_q_i);
      end
    end
  end

  // MEMORY SCHEDULE
  // A group whose first pixel arrives in cycle g reads its row in g + 1 and writes it in g + 4.
  // Groups start at least four cycles apart, so a write and a later read are never in one cycle.
  logic              read_q;
  logic              load_q;
  logic              write_q;
  logic              read_req;
  logic              write_req;
  logic [  MemW-1:0] ram_rdata;
  logic [  MemW-1:0] ram_wdata;
  logic [  MemW-1:0] old_q;
  logic              end_q;

  // An access in the cycle of an abort goes ahead, which keeps the abort off the macro
  // enables. The read feeds nothing once the abort clears load_q, and a row written then
  // is written again by the first transmit of the next frame before any read of it.
  assign read_req  = read_q;
  assign write_req = write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      load_q  <= 1'b0;
      write_q <= 1'b0;
    end else if (proc_abort_i) begin
      read_q  <= 1'b0;
      load_q  <= 1'b0;
      write_q <= 1'b0;
    end else begin
      read_q  <= group_start && !tag_i.first;
      load_q  <= read_q;
      write_q <= group_end && !group_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_q) begin
      old_q <= ram_rdata;
    end
    if (group_end) begin
      end_q <= tag_i.grid_end;
    end
  end

  npa_ram_1rw #(
      .WIDTH(MemW),
      .DEPTH(Rows)
  ) u_image (
      .clk_i  (clk_i),
      .ce_i   (read_req || write_req),
      .we_i   (write_req),
      .addr_i (group_row_q),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // PIXEL SUMS
  // The first transmit adds to zero, so the image is never cleared between frames.
  logic signed [AccW-1:0] sum_i_q[BeatPixels];
  logic signed [AccW-1:0] sum_q_q[BeatPixels];
  logic signed [AccW-1:0] old_i  [BeatPixels];
  logic signed [AccW-1:0] old_q_part[BeatPixels];
  logic signed [TreeW-1:0] add_i[BeatPixels];
  logic signed [TreeW-1:0] add_q[BeatPixels];

  always_comb begin
    for (int pixel = 0; pixel < BeatPixels; pixel++) begin
      old_i[pixel]      = group_first_q ? '0 : old_q[pixel*PixelBits+:AccW];
      old_q_part[pixel] = group_first_q ? '0 : old_q[pixel*PixelBits+AccW+:AccW];
      if (pixel < Held) begin
        add_i[pixel] = held_i_q[pixel];
        add_q[pixel] = held_q_q[pixel];
      end else begin
        add_i[pixel] = $signed(in_i_i);
        add_q[pixel] = $signed(in_q_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_end) begin
      for (int pixel = 0; pixel < BeatPixels; pixel++) begin
        sum_i_q[pixel] <= old_i[pixel] + AccW'(add_i[pixel]);
        sum_q_q[pixel] <= old_q_part[pixel] + AccW'(add_q[pixel]);
      end
    end
  end

  always_comb begin
    for (int pixel = 0; pixel < BeatPixels; pixel++) begin
      ram_wdata[pixel*PixelBits+:AccW]      = sum_i_q[pixel];
      ram_wdata[pixel*PixelBits+AccW+:AccW] = sum_q_q[pixel];
    end
  end

  // HAND-OFF
  // During the last transmit the four sums leave one a cycle instead of being written.
  logic             out_busy_q;
  logic [SlotW-1:0] out_slot_q;
  logic             done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q <= 1'b0;
      out_slot_q <= '0;
      done_q     <= 1'b0;
    end else if (proc_abort_i) begin
      out_busy_q <= 1'b0;
      out_slot_q <= '0;
      done_q     <= 1'b0;
    end else begin
      if (group_end && group_last_q) begin
        out_busy_q <= 1'b1;
        out_slot_q <= '0;
      end else if (out_busy_q) begin
        out_busy_q <= out_slot_q != LastSlot;
        out_slot_q <= out_slot_q + 1'b1;
      end
      done_q <= end_q && (write_req || (out_busy_q && out_slot_q == LastSlot));
    end
  end

  assign out_valid_o = out_busy_q && !proc_abort_i;
  assign out_i_o     = sum_i_q[out_slot_q];
  assign out_q_o     = sum_q_q[out_slot_q];
  assign tag_o       = held_tag_q[out_slot_q];
  assign done_o      = done_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(accum_param_a, NPIX_MAX >= 16 && (NPIX_MAX & (NPIX_MAX - 1)) == 0
                   && AccW >= TreeW + 1)
  `NPA_ASSERT(port_once_a, !(read_req && write_req))
  `NPA_ASSERT(port_free_a, write_req |-> !read_q && !$past(read_q))
  `NPA_ASSERT(pixel_window_a, in_valid_i |-> running_q || dropping_q)
  `NPA_ASSERT(group_whole_a, slot_q != '0 && !proc_abort_i |-> in_valid_i)
  `NPA_ASSERT(group_aligned_a, take && tag_i.grid_start |-> slot_q == '0)
  `NPA_ASSERT(group_kind_a, take && slot_q != '0
              |-> tag_i.first == group_first_q && tag_i.last == group_last_q)
  `NPA_ASSERT(start_idle_a, proc_start_i
              |-> !running_q && slot_q == '0 && !write_q && !out_busy_q)
  `NPA_ASSERT(start_abort_a, !(proc_start_i && proc_abort_i))
  `NPA_ASSERT(row_range_a, group_start |-> 32'(this_row) < Rows)
  `NPA_ASSERT(in_known_a, take |-> !$isunknown({in_i_i, in_q_i, tag_i}))
  `NPA_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `NPA_ASSERT_KNOWN(done_known_a, done_o)
  `NPA_ASSERT(out_known_a, out_valid_o |-> !$isunknown({out_i_o, out_q_o, tag_o}))
  `NPA_COVER(back_to_back_c, write_req ##1 read_req)

endmodule
