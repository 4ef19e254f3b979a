// Control of the banked set array: initialization walk, write register and read refusal
//
// Every bank is walked in parallel at power-up. A write is registered once before it reaches its
// bank, and each read owes one write WR_LAT cycles later, so a read is refused while its bank's
// buffer plus the writes still owed to that bank could overflow it. The banks and the read-data
// multiplexer sit beside this module in shn_set_array.
module shn_set_ctrl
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
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  shn_pwr_e                          pwr_i,
    input  logic                              rd_valid_i,
    output logic                              rd_ready_o,
    output logic                              rd_fire_o,
    input  logic     [SET_W-1:0]              rd_set_i,
    output logic     [ROW_IDX_W-1:0]          fwd_row_o,
    input  logic                              wr_valid_i,
    input  logic     [SET_W-1:0]              wr_set_i,
    input  logic     [ROW_W-1:0]              wr_row_i,
    output logic     [ROW_IDX_W-1:0]          wr_row_idx_o,
    output logic     [ROW_W-1:0]              wr_data_o,
    output logic     [BANKS-1:0]              bank_read_o,
    output logic     [BANKS-1:0]              bank_write_o,
    input  logic     [BANKS-1:0][OCC_W-1:0]   buffer_claim_i,
    input  logic     [BANKS-1:0]              bank_pending_i,
    output logic                              init_done_o,
    output logic     [ROW_IDX_W-1:0]          init_row_o,
    output logic                              busy_o
);

  `include "shn_assert.svh"

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;

  // Initialization walk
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
  assign init_row_o  = init_row_q;

  // Reads in flight
  logic  [WR_LAT-1:0] fly_valid_q;
  bank_t [WR_LAT-1:0] fly_bank_q;
  logic               rd_fire;
  bank_t              rd_bank;

  assign rd_bank   = rd_set_i[BANK_W-1:0];
  assign rd_fire   = rd_valid_i && rd_ready_o;
  assign rd_fire_o = rd_fire;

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
  logic             wr_valid_q;
  logic [SET_W-1:0] wr_set_q;
  logic [ROW_W-1:0] wr_row_q;
  bank_t            wr_bank;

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

  // The row loads in every cycle, so that the write valid, which comes late from the decision,
  // does not steer the whole row. The banks take wr_data_o only under a bank write, which needs
  // wr_valid_q, and the read forwarding reads their own buffers, never this register.
  always_ff @(posedge clk_i) begin
    wr_row_q <= wr_row_i;
  end

  assign wr_bank      = wr_set_q[BANK_W-1:0];
  assign wr_row_idx_o = wr_set_q[SET_W-1:BANK_W];
  assign wr_data_o    = wr_row_q;

  // Bank selects
  for (genvar b = 0; b < BANKS; b++) begin : g_select
    assign bank_read_o[b]  = rd_fire && (rd_bank == bank_t'(b));
    assign bank_write_o[b] = wr_valid_q && (wr_bank == bank_t'(b));
  end

  // A bank's claim: its buffered rows, the registered write if that one needs a slot of its own,
  // and the writes still owed by its reads in flight
  logic [BANKS-1:0][OCC_W-1:0] bank_claim;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_claim[b] = buffer_claim_i[b];
      for (int unsigned k = 0; k < WR_LAT; k++) begin
        bank_claim[b] = bank_claim[b] + OCC_W'(fly_valid_q[k] && (fly_bank_q[k] == bank_t'(b)));
      end
    end
  end

  assign rd_ready_o = init_done_q && (pwr_i == PWR_ON) && (bank_claim[rd_bank] < OCC_W'(WB_DEPTH));

  // Row read last cycle, for the banks' buffer search
  row_idx_t rd_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= '0;
    end else if (rd_fire) begin
      rd_row_q <= rd_set_i[SET_W-1:BANK_W];
    end
  end

  assign fwd_row_o = rd_row_q;

  assign busy_o = !init_done_q || (fly_valid_q != '0) || wr_valid_q || (bank_pending_i != '0);

  // Invariants
  `SHN_ASSERT(
      a_wr_follows_read,
      wr_valid_i |-> fly_valid_q[WR_LAT-1] && (fly_bank_q[WR_LAT-1] == wr_set_i[BANK_W-1:0]),
      clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_rd_before_init, rd_valid_i && rd_ready_o && !init_done_q, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_wr_before_init, wr_valid_i && !init_done_q, clk_i, rst_ni)

endmodule
