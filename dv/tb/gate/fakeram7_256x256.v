// Model of the fakeram7_256x256 macro for netlist simulation: one cycle to read, output held between reads
module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input       [7:0] addr_in,
    input              we_in,
    input       [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[0:255];

  // A write returns the old row, and an unknown address or write enable spoils the array
  always @(posedge clk) begin
    if (ce_in) begin
      if ((^addr_in === 1'bx) || (we_in === 1'bx)) begin : spoil
        integer row;
        for (row = 0; row < 256; row = row + 1) mem[row] <= {256{1'bx}};
        rd_out <= {256{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
        if (we_in) mem[addr_in] <= wd_in;
      end
    end else if (ce_in === 1'bx) begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
