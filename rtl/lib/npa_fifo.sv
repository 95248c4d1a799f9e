// First-word-fall-through FIFO in flops or, when large, in a RAM with a prefetch stage.
`include "npa_assert.svh"

module npa_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit USE_RAM = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit InRam = USE_RAM || (WIDTH * DEPTH > FlopMaxBits);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [CountW-1:0] Full = CountW'(DEPTH);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);

  logic              push;
  logic              pop;
  logic [CountW-1:0] count_q;

  // A flush refuses the push of its own cycle, while a pop in that cycle still takes the head entry.
  assign in_ready_o = count_q != Full && !flush_i;
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  // OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  if (!InRam) begin : g_flops

    // FLOP STORAGE
    logic [WIDTH-1:0] mem_q  [DEPTH];
    logic [ PtrW-1:0] wptr_q;
    logic [ PtrW-1:0] rptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q <= '0;
        rptr_q <= '0;
      end else if (flush_i) begin
        wptr_q <= '0;
        rptr_q <= '0;
      end else begin
        if (push) begin
          wptr_q <= (wptr_q == LastPtr) ? '0 : wptr_q + 1'b1;
        end
        if (pop) begin
          rptr_q <= (rptr_q == LastPtr) ? '0 : rptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wptr_q] <= in_data_i;
      end
    end

    // READ PORT
    // The read goes through a table of 2^PtrW entries whose entries past the last one
    // read zero, so the index never passes the end at a depth that is not a power of two.
    logic [WIDTH-1:0] read_table[1<<PtrW];

    for (genvar entry = 0; entry < (1 << PtrW); entry++) begin : g_read_table
      if (entry < DEPTH) begin : g_entry
        assign read_table[entry] = mem_q[entry];
      end else begin : g_pad
        assign read_table[entry] = '0;
      end
    end

    assign out_valid_o = count_q != '0;
    assign out_data_o  = read_table[rptr_q];

  end else begin : g_ram

    // RAM STORAGE
    logic [  PtrW-1:0] wptr_q;
    logic [  PtrW-1:0] rptr_q;
    logic [CountW-1:0] ram_count_q;
    logic              ram_write;
    logic              ram_read;
    logic              read_pending_q;
    logic [ WIDTH-1:0] ram_rdata;

    // PREFETCH STAGE
    logic [       1:0] buf_count_q;
    logic [ WIDTH-1:0] buf_q          [2];
    logic [       1:0] buf_after_pop;
    logic [       1:0] buf_claimed;
    logic              bypass;

    // A push skips the RAM while the RAM is empty and the buffer has room behind any read in flight.
    assign buf_after_pop = buf_count_q - {1'b0, pop};
    assign buf_claimed = buf_after_pop + {1'b0, read_pending_q};
    assign bypass = push && ram_count_q == '0 && buf_claimed < 2'd2;
    assign ram_write = push && !bypass;
    assign ram_read = ram_count_q != '0 && buf_claimed < 2'd2;

    npa_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_write),
        .waddr_i(wptr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_read),
        .raddr_i(rptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q         <= '0;
        rptr_q         <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
        buf_count_q    <= '0;
      end else if (flush_i) begin
        wptr_q         <= '0;
        rptr_q         <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
        buf_count_q    <= '0;
      end else begin
        if (ram_write) begin
          wptr_q <= (wptr_q == LastPtr) ? '0 : wptr_q + 1'b1;
        end
        if (ram_read) begin
          rptr_q <= (rptr_q == LastPtr) ? '0 : rptr_q + 1'b1;
        end
        if (ram_write != ram_read) begin
          ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        read_pending_q <= ram_read;
        buf_count_q    <= buf_claimed + {1'b0, bypass};
      end
    end

    always_ff @(posedge clk_i) begin
      if (pop) begin
        buf_q[0] <= buf_q[1];
      end
      if (read_pending_q) begin
        buf_q[buf_after_pop[0]] <= ram_rdata;
      end
      if (bypass) begin
        buf_q[buf_claimed[0]] <= in_data_i;
      end
    end

    assign out_valid_o = buf_count_q != '0;
    assign out_data_o  = buf_q[0];

    `NPA_ASSERT(a_buf_bound, buf_count_q <= 2'd2)
    `NPA_ASSERT(a_buf_room, 32'(buf_claimed) + 32'(bypass) <= 2)
    `NPA_ASSERT(a_no_bubble, ram_count_q != '0 |-> buf_count_q != '0 || read_pending_q)
    `NPA_ASSERT(a_count_sum,
                32'(count_q) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(buf_count_q))

  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_depth_param, DEPTH >= 1 && WIDTH >= 1 && (!InRam || DEPTH >= 2))
  `NPA_ASSERT(a_no_push_full, push |-> count_q < Full)
  `NPA_ASSERT(a_no_pop_empty, pop |-> count_q != '0)
  `NPA_ASSERT(a_count_bound, count_q <= Full)
  `NPA_ASSERT(a_out_hold, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o)
  `NPA_ASSERT(a_data_hold, out_valid_o && !out_ready_i && !flush_i |=> $stable(out_data_o))
  `NPA_ASSERT(a_flush_empty, flush_i |=> count_q == '0 && !out_valid_o)
  `NPA_ASSERT_KNOWN(a_ready_known, in_ready_o)
  `NPA_ASSERT_KNOWN(a_valid_known, out_valid_o)

endmodule
