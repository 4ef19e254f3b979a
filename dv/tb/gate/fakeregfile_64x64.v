// Model of the fakeregfile_64x64 macro for netlist simulation: write and read ports on their own
// clocks, masked writes, one cycle to read
module fakeregfile_64x64 (
    output reg  [63:0] rdata_out,
    input       [ 5:0] raddr_in,
    input              ren_in,
    input       [63:0] wdata_in,
    input       [ 5:0] waddr_in,
    input              wen_in,
    input       [63:0] wmask_in,
    input              rclk,
    input              wclk
);

  reg [63:0] mem[0:63];

  // An unknown write address or enable spoils the array
  always @(posedge wclk) begin
    if ((wen_in === 1'bx) || (wen_in && (^waddr_in === 1'bx))) begin : spoil
      integer row;
      for (row = 0; row < 64; row = row + 1) mem[row] <= {64{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the row being written returns the old contents
  always @(posedge rclk) begin
    if (ren_in === 1'bx) begin
      rdata_out <= {64{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
