// Simple dual-port RAM with one write and one registered read port.
`include "npa_assert.svh"

module npa_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,   // assertions only
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // MACRO SELECTION
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroOverhead = 50;  // um2 per macro for straps, pin access and muxing
  localparam int unsigned NumShapes = 2;

  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;   // um2 with the 2 um placement halo on every side
  } shape_t;

  // fakeregfile_128x64 is not offered: its M4 supply pins end level with the signal pins at
  // the macro edge, and the router cannot reach those pins without a spacing fault.
  function automatic shape_t shape_info(input int unsigned shape);
    case (shape)
      0: return '{words: 64, bits: 64, area: 396};  // fakeregfile_64x64
      default: return '{words: 32, bits: 46, area: 210};  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Cheapest shape, or -1 for flops when no shape is at least half used.
  function automatic int best_shape();
    shape_t info;
    int     best;
    longint best_cost;
    longint cost;
    longint tiles;
    longint used_bits;
    longint macro_bits;
    best      = -1;
    best_cost = 0;
    used_bits = longint'(DEPTH) * longint'(WIDTH);
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      info       = shape_info(shape);
      tiles      = longint'(ceil_div(DEPTH, info.words)) * longint'(ceil_div(WIDTH, info.bits));
      cost       = tiles * (longint'(info.area) + longint'(MacroOverhead));
      macro_bits = tiles * longint'(info.words) * longint'(info.bits);
      if ((used_bits > longint'(FlopMaxBits) || 2 * used_bits >= macro_bits) &&
          (best < 0 || cost < best_cost)) begin
        best      = int'(shape);
        best_cost = cost;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam int Shape = best_shape();
`elsif NPA_RAM_MACROS
  localparam int Shape = best_shape();
`else
  localparam int Shape = -1;
`endif

  if (Shape < 0) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
`ifndef SYNTHESIS
        // A read and a write of one address may come in either order, and the model returns X.
        if (we_i && waddr_i == raddr_i) begin
          rdata_q <= 'x;
        end
`endif
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // MACRO TILING
    localparam shape_t Info = shape_info(Shape);
    localparam int unsigned MacroBits = Info.bits;
    localparam int unsigned MacroAddrW = $clog2(Info.words);
    localparam int unsigned Rows = ceil_div(DEPTH, Info.words);
    localparam int unsigned Cols = ceil_div(WIDTH, MacroBits);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrW = MacroAddrW + ((Rows > 1) ? RowW : 0);
    localparam int unsigned FullW = Cols * MacroBits;

    logic [ FullAddrW-1:0] waddr_full;
    logic [ FullAddrW-1:0] raddr_full;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [      RowW-1:0] wrow;
    logic [      RowW-1:0] rrow;
    logic [      RowW-1:0] rrow_q;
    logic [     FullW-1:0] wdata_full;
    logic [     FullW-1:0] row_rdata   [1<<RowW];  // rows past the last read zero

    assign waddr_full  = FullAddrW'(waddr_i);
    assign raddr_full  = FullAddrW'(raddr_i);
    assign macro_waddr = waddr_full[MacroAddrW-1:0];
    assign macro_raddr = raddr_full[MacroAddrW-1:0];
    assign wdata_full  = FullW'(wdata_i);

    if (Rows > 1) begin : g_row_select
      assign wrow = waddr_full[FullAddrW-1:MacroAddrW];
      assign rrow = raddr_full[FullAddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // Only the row select is registered, because the macro outputs hold between reads.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam logic [RowW-1:0] RowIndex = RowW'(row);

      logic row_we;
      logic row_re;

      assign row_we = we_i && (wrow == RowIndex);
      assign row_re = re_i && (rrow == RowIndex);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroBits-1:0] tile_rdata;

        if (Shape == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_full[col*MacroBits+:MacroBits]),
              .wmask_in ({MacroBits{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_full[col*MacroBits+:MacroBits]),
              .wmask_in ({MacroBits{1'b1}})
          );
        end

        assign row_rdata[row][col*MacroBits+:MacroBits] = tile_rdata;
      end
    end

    for (genvar pad = Rows; pad < (1 << RowW); pad++) begin : g_pad_row
      assign row_rdata[pad] = '0;
    end

    assign rdata_o = row_rdata[rrow_q][WIDTH-1:0];

  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_depth_param, DEPTH >= 2 && WIDTH >= 1)
  `NPA_ASSERT(a_waddr_range, we_i |-> (32'(waddr_i) < DEPTH))
  `NPA_ASSERT(a_raddr_range, re_i |-> (32'(raddr_i) < DEPTH))
  `NPA_ASSERT(a_no_collision, (we_i && re_i) |-> (waddr_i != raddr_i))

endmodule
