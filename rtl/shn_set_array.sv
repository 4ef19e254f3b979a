// Banked single-port set array with a write buffer in front of each bank
//
// A set is one row of bank (set % BANKS). A read returns its row the next cycle and takes a buffered
// write to that row in preference to the RAM. Each write is registered once and then goes into its
// bank's buffer, which drains into the RAM in cycles when the bank is not read. Every write belongs
// to the read made WR_LAT cycles earlier, so a read is refused while the buffer plus the writes
// still owed by reads in flight could overflow. Each bank, with its buffer, is a module of its own
// (shn_set_bank), so that the layout can take one bank alone.
module shn_set_array
  import shn_pkg::*;
#(
    parameter int unsigned ROW_W = 64,
    parameter int unsigned SETS = 256,
    parameter int unsigned BANKS = 8,
    parameter int unsigned WB_DEPTH = 4,
    parameter int unsigned WR_LAT = 3,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned ROWS = SETS / BANKS,
    localparam int unsigned ROW_IDX_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned OCC_W = $clog2(WB_DEPTH + WR_LAT + 2)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  shn_pwr_e             pwr_i,
    input  logic                 rd_valid_i,
    output logic                 rd_ready_o,
    input  logic     [SET_W-1:0] rd_set_i,
    output logic     [ROW_W-1:0] rd_row_o,
    input  logic                 wr_valid_i,
    input  logic     [SET_W-1:0] wr_set_i,
    input  logic     [ROW_W-1:0] wr_row_i,
    output logic                 init_done_o,
    output logic                 busy_o
);

  `include "shn_assert.svh"

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;

  // Initialization walk, every bank in parallel
  row_idx_t init_row_q;
  logic     init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q && (pwr_i == PWR_ON)) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == row_idx_t'(ROWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Reads in flight, each owing at most one write WR_LAT cycles after its read
  logic  [WR_LAT-1:0] fly_valid_q;
  bank_t [WR_LAT-1:0] fly_bank_q;
  logic               rd_fire;
  bank_t              rd_bank;

  assign rd_bank = rd_set_i[BANK_W-1:0];
  assign rd_fire = rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_valid_q <= '0;
      fly_bank_q  <= '0;
    end else begin
      fly_valid_q <= {fly_valid_q[WR_LAT-2:0], rd_fire};
      fly_bank_q  <= {fly_bank_q[WR_LAT-2:0], rd_bank};
    end
  end

  // Write register. The decision behind a write is too deep to merge into the buffers in the
  // same cycle, so the write lands in the buffer one cycle later. A read in that cycle still finds
  // it, because the buffer is searched in the cycle after the read.
  logic                 wr_valid_q;
  logic     [SET_W-1:0] wr_set_q;
  logic     [ROW_W-1:0] wr_row_q;
  bank_t                wr_bank;
  row_idx_t             wr_row_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_set_q   <= '0;
    end else begin
      wr_valid_q <= wr_valid_i;
      if (wr_valid_i) begin
        wr_set_q <= wr_set_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wr_row_q <= wr_row_i;
    end
  end

  assign wr_bank    = wr_set_q[BANK_W-1:0];
  assign wr_row_idx = wr_set_q[SET_W-1:BANK_W];

  // Banks, each with its own write buffer
  logic     [BANKS-1:0]            bank_read;
  logic     [BANKS-1:0]            bank_write;
  logic     [BANKS-1:0][OCC_W-1:0] bank_claim;
  logic     [BANKS-1:0][OCC_W-1:0] buffer_claim;
  logic     [BANKS-1:0][ROW_W-1:0] bank_rdata;
  logic     [BANKS-1:0]            bank_pending;
  row_idx_t                        rd_row_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_read[b]  = rd_fire && (rd_bank == bank_t'(b));
    assign bank_write[b] = wr_valid_q && (wr_bank == bank_t'(b));

    shn_set_bank #(
        .ROW_W   (ROW_W),
        .ROWS    (ROWS),
        .WB_DEPTH(WB_DEPTH),
        .CLAIM_W (OCC_W)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .pwr_i      (pwr_i),
        .init_done_i(init_done_q),
        .init_row_i (init_row_q),
        .rd_i       (bank_read[b]),
        .rd_row_i   (rd_set_i[SET_W-1:BANK_W]),
        .fwd_row_i  (rd_row_q),
        .rd_data_o  (bank_rdata[b]),
        .wr_i       (bank_write[b]),
        .wr_row_i   (wr_row_idx),
        .wr_data_i  (wr_row_q),
        .claim_o    (buffer_claim[b]),
        .pending_o  (bank_pending[b])
    );
  end

  // A bank's claim: its buffered rows, the registered write if that one needs a slot of its own,
  // and the writes still owed by its reads in flight
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_claim[b] = buffer_claim[b];
      for (int unsigned k = 0; k < WR_LAT; k++) begin
        bank_claim[b] = bank_claim[b] + OCC_W'(fly_valid_q[k] && (fly_bank_q[k] == bank_t'(b)));
      end
    end
  end

  assign rd_ready_o = init_done_q && (pwr_i == PWR_ON) && (bank_claim[rd_bank] < OCC_W'(WB_DEPTH));

  // Read data from the bank read last cycle, which has already taken a buffered row in place of
  // the RAM's
  bank_t rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
      rd_row_q  <= '0;
    end else begin
      if (rd_fire) begin
        rd_bank_q <= rd_bank;
        rd_row_q  <= rd_set_i[SET_W-1:BANK_W];
      end
    end
  end

  assign rd_row_o = bank_rdata[rd_bank_q];

  assign busy_o   = !init_done_q || (fly_valid_q != '0) || wr_valid_q || (bank_pending != '0);

  // Invariants
  `SHN_ASSERT(
      a_wr_follows_read,
      wr_valid_i |-> fly_valid_q[WR_LAT-1] && (fly_bank_q[WR_LAT-1] == wr_set_i[BANK_W-1:0]),
      clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_rd_before_init, rd_valid_i && rd_ready_o && !init_done_q, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_wr_before_init, wr_valid_i && !init_done_q, clk_i, rst_ni)

endmodule
