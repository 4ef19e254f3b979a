// One bank of the set array: a single-port RAM with a write buffer in front of it
//
// Writes go into the buffer, merging with a buffered write to the same row, and the buffer drains
// into the RAM in cycles when the bank is not read. A read returns the RAM row the next cycle, or
// the buffered row when that row is still waiting. The array around the banks decides which reads
// are accepted, so the buffer never overflows.
module shn_set_bank
  import shn_pkg::*;
#(
    parameter int unsigned ROW_W = 64,
    parameter int unsigned ROWS = 32,
    parameter int unsigned WB_DEPTH = 4,
    parameter int unsigned CLAIM_W = $clog2(WB_DEPTH + 2),
    localparam int unsigned ROW_IDX_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  shn_pwr_e                 pwr_i,
    input  logic                     init_done_i,
    input  logic     [ROW_IDX_W-1:0] init_row_i,
    input  logic                     rd_i,
    input  logic     [ROW_IDX_W-1:0] rd_row_i,
    input  logic     [ROW_IDX_W-1:0] fwd_row_i,
    output logic     [    ROW_W-1:0] rd_data_o,
    input  logic                     wr_i,
    input  logic     [ROW_IDX_W-1:0] wr_row_i,
    input  logic     [    ROW_W-1:0] wr_data_i,
    output logic     [  CLAIM_W-1:0] claim_o,
    output logic                     pending_o
);

  `include "shn_assert.svh"

  typedef logic [ROW_IDX_W-1:0] row_idx_t;

  logic     [WB_DEPTH-1:0]            wb_valid_q;
  row_idx_t [WB_DEPTH-1:0]            wb_row_q;
  logic     [WB_DEPTH-1:0][ROW_W-1:0] wb_data_q;
  logic                               drain;
  logic     [WB_DEPTH-1:0]            drain_slot;
  logic     [WB_DEPTH-1:0]            wr_slot;
  logic                               wr_new;
  logic                               wb_overflow;

  // Claim on the buffer: its rows, and the incoming write if that one needs a slot of its own
  always_comb begin
    claim_o = CLAIM_W'(wr_new);
    for (int unsigned d = 0; d < WB_DEPTH; d++) begin
      claim_o = claim_o + CLAIM_W'(wb_valid_q[d]);
    end
  end

  assign pending_o  = (wb_valid_q != '0);

  // Slots are unordered, because their rows are distinct. The lowest valid slot drains.
  assign drain      = init_done_i && (pwr_i == PWR_ON) && (wb_valid_q != '0) && !rd_i;
  assign drain_slot = wb_valid_q & ~(wb_valid_q - 1'b1);

  // A write merges into the slot of its row, else takes the lowest free slot. Only the valid bits
  // follow the drain, so that the data registers do not wait for this cycle's read. A write that
  // merges into the slot being drained keeps the slot, and the RAM gets the row again later.
  always_comb begin
    logic [WB_DEPTH-1:0] match;
    logic [WB_DEPTH-1:0] free;
    match       = '0;
    free        = ~wb_valid_q;
    wr_slot     = '0;
    wr_new      = 1'b0;
    wb_overflow = 1'b0;
    if (wr_i) begin
      for (int unsigned d = 0; d < WB_DEPTH; d++) begin
        match[d] = wb_valid_q[d] && (wb_row_q[d] == wr_row_i);
      end
      wr_new = (match == '0);
      if (match != '0) begin
        wr_slot = match;
      end else begin
        wr_slot = free & ~(free - 1'b1);
      end
      wb_overflow = (wr_slot == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_row_q   <= '0;
    end else begin
      for (int unsigned d = 0; d < WB_DEPTH; d++) begin
        if (wr_slot[d]) begin
          wb_valid_q[d] <= 1'b1;
          wb_row_q[d]   <= wr_row_i;
        end else if (drain && drain_slot[d]) begin
          wb_valid_q[d] <= 1'b0;
        end
      end
    end
  end

  // Row data needs no reset, it is qualified by wb_valid_q
  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < WB_DEPTH; d++) begin
      if (wr_slot[d]) begin
        wb_data_q[d] <= wr_data_i;
      end
    end
  end

  // RAM port: initialization, then reads ahead of the drain
  logic                 ram_req;
  logic                 ram_we;
  row_idx_t             ram_addr;
  logic     [ROW_W-1:0] ram_wdata;
  logic     [ROW_W-1:0] ram_rdata;
  row_idx_t             drain_row;
  logic     [ROW_W-1:0] drain_data;

  always_comb begin
    drain_row  = wb_row_q[0];
    drain_data = wb_data_q[0];
    for (int unsigned d = 1; d < WB_DEPTH; d++) begin
      if (drain_slot[d]) begin
        drain_row  = wb_row_q[d];
        drain_data = wb_data_q[d];
      end
    end
  end

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = rd_row_i;
    ram_wdata = drain_data;
    if (!init_done_i) begin
      ram_req   = (pwr_i == PWR_ON);
      ram_we    = 1'b1;
      ram_addr  = init_row_i;
      ram_wdata = '0;
    end else if (rd_i) begin
      ram_req = 1'b1;
    end else if (drain) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = drain_row;
    end
  end

  shn_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk_i  (clk_i),
      .pwr_i  (pwr_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Read data, forwarded from the buffer when the row is still there. fwd_row_i is the row of
  // the last read, which the array holds for every bank.
  logic [WB_DEPTH-1:0] fwd_hit;

  always_comb begin
    rd_data_o = ram_rdata;
    for (int unsigned d = 0; d < WB_DEPTH; d++) begin
      fwd_hit[d] = wb_valid_q[d] && (wb_row_q[d] == fwd_row_i);
      if (fwd_hit[d]) begin
        rd_data_o = wb_data_q[d];
      end
    end
  end

  // Invariants
  `SHN_ASSERT(a_fwd_one_copy, rd_i |=> $onehot0(fwd_hit), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_wb_overflow, wb_overflow, clk_i, rst_ni)

  for (genvar d = 1; d < WB_DEPTH; d++) begin : g_pair
    for (genvar e = 0; e < d; e++) begin : g_other
      `SHN_ASSERT(a_wb_unique_row, wb_valid_q[d] && wb_valid_q[e] |-> (wb_row_q[d] != wb_row_q[e]),
                  clk_i, rst_ni)
    end
  end

endmodule
