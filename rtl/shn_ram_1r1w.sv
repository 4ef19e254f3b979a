// Two-port RAM wrapper (one read, one write port) with a power-state input
module shn_ram_1r1w
  import shn_pkg::*;
#(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk_i,
    input  shn_pwr_e              pwr_i,
    input  logic                  we_i,
    input  logic     [ADDR_W-1:0] waddr_i,
    input  logic     [ WIDTH-1:0] wdata_i,
    input  logic                  re_i,
    input  logic     [ADDR_W-1:0] raddr_i,
    output logic     [ WIDTH-1:0] rdata_o
);

`ifdef SHN_ASAP7_CELLS
  // Macro choice
  // The tiling with the fewest macros wins, then the smaller macro, as for the single-port
  // wrapper. The write mask is tied high.
  localparam int unsigned N_MACROS = 3;
  localparam int unsigned MACRO_WIDTHS[N_MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_DEPTHS[N_MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_AREAS[N_MACROS] = '{281, 234, 102};

  function automatic int unsigned macro_tiles(input int unsigned macro);
    return ((DEPTH + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro]) *
        ((WIDTH + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro]);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    int unsigned tiles;
    int unsigned best_tiles = macro_tiles(0);
    for (int unsigned macro = 1; macro < N_MACROS; macro++) begin
      tiles = macro_tiles(macro);
      if ((tiles < best_tiles) ||
          ((tiles == best_tiles) && (MACRO_AREAS[macro] < MACRO_AREAS[best]))) begin
        best = macro;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  // Arrays over 4,096 bits go to the macros, smaller ones to flops
  localparam bit USE_MACROS = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Behavioural array, also the flops of small arrays in synthesis
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;
  logic [WIDTH-1:0] array_rdata;

  if (USE_MACROS) begin : g_macros
`ifdef SHN_ASAP7_CELLS
    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_W = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_D = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_D);
    localparam int unsigned TILES_W = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned TILES_D = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned SEL_W = (TILES_D > 1) ? $clog2(TILES_D) : 1;

    logic [   MACRO_ADDR_W-1:0]                      macro_waddr;
    logic [   MACRO_ADDR_W-1:0]                      macro_raddr;
    logic [          SEL_W-1:0]                      wr_sel;
    logic [          SEL_W-1:0]                      rd_sel;
    logic [TILES_W*MACRO_W-1:0]                      wdata_pad;
    logic [        TILES_D-1:0]                      tile_we;
    logic [        TILES_D-1:0]                      tile_re;
    logic [        TILES_D-1:0][TILES_W*MACRO_W-1:0] tile_rdata;

    // Rows and tiles of both ports
    if (TILES_D > 1) begin : g_deep
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign wr_sel      = SEL_W'(waddr_i >> MACRO_ADDR_W);
      assign rd_sel      = SEL_W'(raddr_i >> MACRO_ADDR_W);
    end else begin : g_shallow
      assign macro_waddr = MACRO_ADDR_W'(waddr_i);
      assign macro_raddr = MACRO_ADDR_W'(raddr_i);
      assign wr_sel      = '0;
      assign rd_sel      = '0;
    end

    assign wdata_pad = (TILES_W * MACRO_W)'(wdata_i);

    for (genvar d = 0; d < TILES_D; d++) begin : g_row
      assign tile_we[d] = we_i && (wr_sel == SEL_W'(d));
      assign tile_re[d] = re_i && (rd_sel == SEL_W'(d));

      for (genvar w = 0; w < TILES_W; w++) begin : g_col
        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we[d]),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (tile_re[d]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we[d]),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (tile_re[d]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_we[d]),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (tile_re[d]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
        endcase
      end
    end

    // Read data of the tile that was read; a cycle without a read keeps the selection
    if (TILES_D > 1) begin : g_rd_mux
      logic [SEL_W-1:0] rd_sel_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rd_sel_q <= rd_sel;
        end
      end

      assign array_rdata = WIDTH'(tile_rdata[rd_sel_q]);
    end else begin : g_rd_direct
      assign array_rdata = WIDTH'(tile_rdata[0]);
    end
`endif
  end else begin : g_flops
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

    assign array_rdata = rdata_q;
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
    pwr_q   = PWR_ON;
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

  assign rdata_o = lost_q ? 'x : array_rdata;
`else
  assign rdata_o = array_rdata;
`endif

endmodule
