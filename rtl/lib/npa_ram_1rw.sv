// Single-port RAM with a registered read and full-width writes.
`include "npa_assert.svh"

module npa_ram_1rw #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 128
) (
  input  logic                     clk_i,
  input  logic                     ce_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  output logic [        WIDTH-1:0] rdata_o
);

  // MACRO SELECTION
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroOverhead = 50;  // um2 per macro for straps, pin access and muxing
  localparam int unsigned NumShapes = 15;

  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;   // um2 with the 2 um placement halo on every side
  } shape_t;

  function automatic shape_t shape_info(input int unsigned shape);
    case (shape)
      0: return '{words: 128, bits: 64, area: 530};  // fakeram7_128x64
      1: return '{words: 2048, bits: 39, area: 4151};  // fakeram7_2048x39
      2: return '{words: 256, bits: 256, area: 3278};  // fakeram7_256x256
      3: return '{words: 256, bits: 32, area: 569};  // fakeram7_256x32
      4: return '{words: 256, bits: 34, area: 595};  // fakeram7_256x34
      5: return '{words: 64, bits: 21, area: 145};  // fakeram7_64x21
      6: return '{words: 64, bits: 25, area: 171};  // fakeram7_64x25
      7: return '{words: 64, bits: 256, area: 1892};  // fakeram7_64x256
      8: return '{words: 64, bits: 28, area: 186};  // fakeram7_64x28
      9: return '{words: 256, bits: 128, area: 1823};  // fakeram_256x128
      10: return '{words: 256, bits: 64, area: 953};  // fakeram_256x64
      11: return '{words: 32, bits: 46, area: 153};  // fakeram_32x46
      12: return '{words: 512, bits: 8, area: 376};  // fakeram_512x8
      13: return '{words: 64, bits: 20, area: 142};  // fakeram_64x20
      default: return '{words: 64, bits: 22, area: 150};  // fakeram_64x22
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

  logic read;

  assign read = ce_i && !we_i;

  if (Shape < 0) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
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

    logic [ FullAddrW-1:0] addr_full;
    logic [MacroAddrW-1:0] macro_addr;
    logic [      RowW-1:0] row;
    logic [      RowW-1:0] row_q;
    logic [     FullW-1:0] wdata_full;
    logic [     FullW-1:0] row_rdata  [1<<RowW];  // rows past the last read zero

    assign addr_full  = FullAddrW'(addr_i);
    assign macro_addr = addr_full[MacroAddrW-1:0];
    assign wdata_full = FullW'(wdata_i);

    if (Rows > 1) begin : g_row_select
      assign row = addr_full[FullAddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    // Only the row select is registered, because the macro outputs hold between reads.
    always_ff @(posedge clk_i) begin
      if (read) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      localparam logic [RowW-1:0] RowIndex = RowW'(r);

      logic row_ce;

      assign row_ce = ce_i && (row == RowIndex);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroBits-1:0] tile_rdata;

        if (Shape == 0) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 1) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 2) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 3) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 4) begin : g_256x34
          fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 5) begin : g_64x21
          fakeram7_64x21 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 6) begin : g_64x25
          fakeram7_64x25 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 7) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 8) begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 9) begin : g_256x128
          fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 10) begin : g_256x64
          fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 11) begin : g_32x46
          fakeram_32x46 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 12) begin : g_512x8
          fakeram_512x8 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else if (Shape == 13) begin : g_64x20
          fakeram_64x20 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end else begin : g_64x22
          fakeram_64x22 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_full[col*MacroBits+:MacroBits]),
            .rd_out (tile_rdata)
          );
        end

        assign row_rdata[r][col*MacroBits+:MacroBits] = tile_rdata;
      end
    end

    for (genvar pad = Rows; pad < (1 << RowW); pad++) begin : g_pad_row
      assign row_rdata[pad] = '0;
    end

    assign rdata_o = row_rdata[row_q][WIDTH-1:0];

  end

  // ASSERTIONS
  `NPA_ASSERT_INIT(a_shape_param, DEPTH >= 2 && WIDTH >= 1)
  `NPA_ASSERT(a_addr_range, ce_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
