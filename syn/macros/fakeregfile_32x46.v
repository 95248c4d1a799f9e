// Simulation model of the 32 x 46 register file with one read and one write port.
module fakeregfile_32x46 (
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [ 4:0] raddr_in,
  output reg  [45:0] rdata_out,
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [ 4:0] waddr_in,
  input  wire [45:0] wdata_in,
  input  wire [45:0] wmask_in
);

  reg [45:0] mem[0:31];
  integer word;

  // READ PORT
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
      // A read of the word being written sees X, because their order is not defined.
      if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
        rdata_out <= {46{1'bx}};
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {46{1'bx}};
    end
  end

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in !== 1'bx) begin
        mem[waddr_in] <= {46{1'bx}};
      end else begin
        for (word = 0; word < 32; word = word + 1) begin
          mem[word] <= {46{1'bx}};
        end
      end
    end
  end

endmodule
