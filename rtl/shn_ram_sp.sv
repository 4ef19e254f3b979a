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

`ifndef SYNTHESIS
  // An access to a RAM that is not ON is an error. OFF loses the contents: each
  // row remembers the power epoch it was written in, and a read of a row from an
  // earlier epoch returns unknown data.
  int unsigned epoch_q;
  int unsigned row_epoch[DEPTH];
  shn_pwr_e    pwr_q;
  logic        lost_q;

  initial begin
    epoch_q = 0;
    pwr_q = PWR_ON;
  end

  always @(posedge clk_i) begin
    pwr_q <= pwr_i;
    if ((pwr_i == PWR_OFF) && (pwr_q != PWR_OFF)) begin
      epoch_q <= epoch_q + 1;
    end
    if (req_i && (pwr_i != PWR_ON)) begin
      $error("shn_ram_sp %m: access while power state is %s", pwr_i.name());
    end
  end

  always @(posedge clk_i) begin
    if (req_i && we_i) begin
      row_epoch[addr_i] <= epoch_q;
    end
    if (req_i && !we_i) begin
      lost_q <= (row_epoch[addr_i] != epoch_q);
    end
  end

  assign rdata_o = lost_q ? 'x : rdata_q;
`else
  assign rdata_o = rdata_q;
`endif

endmodule
