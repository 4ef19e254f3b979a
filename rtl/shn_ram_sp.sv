// Single-port RAM wrapper with a power-state input
module shn_ram_sp
  import shn_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  shn_pwr_e          pwr_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Behavioural array; synthesis maps arrays over 4,096 bits to the PDK's macros
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // An access to a RAM that is not ON is an error; OFF loses the contents
  always @(posedge clk_i) begin
    if (req_i && (pwr_i != PWR_ON)) begin
      $error("shn_ram_sp %m: access while power state is %s", pwr_i.name());
    end
  end

  always @(pwr_i) begin
    if (pwr_i == PWR_OFF) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem[row] = 'x;
      end
    end
  end
`endif

endmodule
