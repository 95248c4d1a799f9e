// Simulation model of the 128 x 64 register file with one read and one write port.
module fakeregfile_128x64 (
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [ 6:0] raddr_in,
  output reg  [63:0] rdata_out,
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [ 6:0] waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:127];
  integer word;

  // READ PORT
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
      // A read of the word being written sees X, because their order is not defined.
      if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
        rdata_out <= {64{1'bx}};
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in !== 1'bx) begin
        mem[waddr_in] <= {64{1'bx}};
      end else begin
        for (word = 0; word < 128; word = word + 1) begin
          mem[word] <= {64{1'bx}};
        end
      end
    end
  end

endmodule
