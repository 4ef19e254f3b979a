// Two-port RAM wrapper (one read, one write port) with a power-state input
module shn_ram_1r1w
  import shn_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  shn_pwr_e          pwr_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  // A read of the row being written returns the old contents
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem[raddr_i];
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
    if ((we_i || re_i) && (pwr_i != PWR_ON)) begin
      $error("shn_ram_1r1w %m: access while power state is %s", pwr_i.name());
    end
  end

  always @(posedge clk_i) begin
    if (we_i) begin
      row_epoch[waddr_i] <= epoch_q;
    end
    if (re_i) begin
      lost_q <= (row_epoch[raddr_i] != epoch_q);
    end
  end

  assign rdata_o = lost_q ? 'x : rdata_q;
`else
  assign rdata_o = rdata_q;
`endif

endmodule
