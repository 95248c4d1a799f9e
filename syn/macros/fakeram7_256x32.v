// Simulation model of the 256 x 32 single-port macro.
module fakeram7_256x32 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [ 7:0] addr_in,
  input  wire [31:0] wd_in,
  output reg  [31:0] rd_out
);

  reg [31:0] mem[0:255];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= {32{1'bx}};
    end

    // An unknown enable or address spoils the words it may have written.
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in !== 1'bx) begin
        mem[addr_in] <= {32{1'bx}};
      end else begin
        for (word = 0; word < 256; word = word + 1) begin
          mem[word] <= {32{1'bx}};
        end
      end
    end
  end

endmodule
