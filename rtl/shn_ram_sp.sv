// Single-port RAM wrapper with a power-state input
module shn_ram_sp
  import shn_pkg::*;
#(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk_i,
    input  shn_pwr_e              pwr_i,
    input  logic                  req_i,
    input  logic                  we_i,
    input  logic     [ADDR_W-1:0] addr_i,
    input  logic     [ WIDTH-1:0] wdata_i,
    output logic     [ WIDTH-1:0] rdata_o
);

`ifdef SHN_ASAP7_CELLS
  // Macro choice
  // The tiling with the fewest macros wins, then the smaller macro, because every macro
  // brings its own halo, pins and power straps. Sizes and areas (um2) are from the LEF.
  localparam int unsigned N_MACROS = 9;
  localparam int unsigned MACRO_WIDTHS[N_MACROS] = '{39, 256, 256, 34, 32, 64, 21, 25, 28};
  localparam int unsigned MACRO_DEPTHS[N_MACROS] = '{2048, 256, 64, 256, 256, 128, 64, 64, 64};
  localparam int unsigned MACRO_AREAS[N_MACROS] = '{3387, 2793, 1556, 375, 351, 361, 62, 79, 88};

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

    logic [   MACRO_ADDR_W-1:0]                      macro_addr;
    logic [TILES_W*MACRO_W-1:0]                      wdata_pad;
    logic [        TILES_D-1:0]                      tile_ce;
    logic [        TILES_D-1:0][TILES_W*MACRO_W-1:0] tile_rdata;
    logic [          SEL_W-1:0]                      tile_sel;

    // Row and tile of the access
    if (TILES_D > 1) begin : g_deep
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign tile_sel   = SEL_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_shallow
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign tile_sel   = '0;
    end

    assign wdata_pad = (TILES_W * MACRO_W)'(wdata_i);

    for (genvar d = 0; d < TILES_D; d++) begin : g_row
      assign tile_ce[d] = req_i && (tile_sel == SEL_W'(d));

      for (genvar w = 0; w < TILES_W; w++) begin : g_col
        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk_i),
                .ce_in (tile_ce[d]),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (wdata_pad[w*MACRO_W+:MACRO_W]),
                .rd_out(tile_rdata[d][w*MACRO_W+:MACRO_W])
            );
          end
        endcase
      end
    end

    // Read data of the tile that was read; a write or an idle cycle keeps the selection
    if (TILES_D > 1) begin : g_rd_mux
      logic [SEL_W-1:0] rd_sel_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          rd_sel_q <= tile_sel;
        end
      end

      assign array_rdata = WIDTH'(tile_rdata[rd_sel_q]);
    end else begin : g_rd_direct
      assign array_rdata = WIDTH'(tile_rdata[0]);
    end
`endif
  end else begin : g_flops
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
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

  assign rdata_o = lost_q ? 'x : array_rdata;
`else
  assign rdata_o = array_rdata;
`endif

endmodule
