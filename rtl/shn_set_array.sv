// Banked single-port set array with a write buffer in front of each bank
//
// A set is one row of bank (set % BANKS). A read returns its row the next cycle and takes a buffered
// write to that row in preference to the RAM. Each write is registered once and then goes into its
// bank's buffer, which drains into the RAM in cycles when the bank is not read. Every write belongs
// to the read made WR_LAT cycles earlier, so a read is refused while the buffer plus the writes
// still owed by reads in flight could overflow.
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

  // Write buffers
  logic     [BANKS-1:0][WB_DEPTH-1:0]            wb_valid_q;
  row_idx_t [BANKS-1:0][WB_DEPTH-1:0]            wb_row_q;
  logic     [BANKS-1:0][WB_DEPTH-1:0][ROW_W-1:0] wb_data_q;
  logic     [BANKS-1:0]                          bank_read;
  logic     [BANKS-1:0]                          bank_drain;
  logic     [BANKS-1:0][WB_DEPTH-1:0]            drain_slot;
  logic     [BANKS-1:0][   OCC_W-1:0]            bank_claim;
  logic     [BANKS-1:0]                          wr_new;
  logic     [BANKS-1:0][   ROW_W-1:0]            bank_rdata;

  // A bank's claim: its buffered rows, the writes still owed by its reads in flight, and the
  // registered write if that one needs a slot of its own
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_read[b]  = rd_fire && (rd_bank == bank_t'(b));
      bank_drain[b] = init_done_q && (pwr_i == PWR_ON) && (wb_valid_q[b] != '0) && !bank_read[b];
      bank_claim[b] = OCC_W'(wr_new[b]);
      for (int unsigned d = 0; d < WB_DEPTH; d++) begin
        bank_claim[b] = bank_claim[b] + OCC_W'(wb_valid_q[b][d]);
      end
      for (int unsigned k = 0; k < WR_LAT; k++) begin
        bank_claim[b] = bank_claim[b] + OCC_W'(fly_valid_q[k] && (fly_bank_q[k] == bank_t'(b)));
      end
    end
  end

  assign rd_ready_o = init_done_q && (pwr_i == PWR_ON) && (bank_claim[rd_bank] < OCC_W'(WB_DEPTH));

  // Slots are unordered, because their rows are distinct. The lowest valid slot drains.
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      drain_slot[b] = wb_valid_q[b] & ~(wb_valid_q[b] - 1'b1);
    end
  end

  // A write merges into the slot of its row, else takes the lowest free slot. Only the valid bits
  // follow the drain, so that the data registers do not wait for this cycle's read. A write that
  // merges into the slot being drained keeps the slot, and the RAM gets the row again later.
  logic [BANKS-1:0][WB_DEPTH-1:0] wr_slot;
  logic [BANKS-1:0]               wb_overflow;

  always_comb begin
    wr_slot     = '0;
    wr_new      = '0;
    wb_overflow = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [WB_DEPTH-1:0] match;
      logic [WB_DEPTH-1:0] free;
      match = '0;
      free  = ~wb_valid_q[b];
      if (wr_valid_q && (wr_bank == bank_t'(b))) begin
        for (int unsigned d = 0; d < WB_DEPTH; d++) begin
          match[d] = wb_valid_q[b][d] && (wb_row_q[b][d] == wr_row_idx);
        end
        wr_new[b] = (match == '0);
        if (match != '0) begin
          wr_slot[b] = match;
        end else begin
          wr_slot[b] = free & ~(free - 1'b1);
        end
        wb_overflow[b] = (wr_slot[b] == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_row_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned d = 0; d < WB_DEPTH; d++) begin
          if (wr_slot[b][d]) begin
            wb_valid_q[b][d] <= 1'b1;
            wb_row_q[b][d]   <= wr_row_idx;
          end else if (bank_drain[b] && drain_slot[b][d]) begin
            wb_valid_q[b][d] <= 1'b0;
          end
        end
      end
    end
  end

  // Row data needs no reset, it is qualified by wb_valid_q
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned d = 0; d < WB_DEPTH; d++) begin
        if (wr_slot[b][d]) begin
          wb_data_q[b][d] <= wr_row_q;
        end
      end
    end
  end

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                 ram_req;
    logic                 ram_we;
    row_idx_t             ram_addr;
    logic     [ROW_W-1:0] ram_wdata;

    row_idx_t             drain_row;
    logic     [ROW_W-1:0] drain_data;

    always_comb begin
      drain_row  = wb_row_q[b][0];
      drain_data = wb_data_q[b][0];
      for (int unsigned d = 1; d < WB_DEPTH; d++) begin
        if (drain_slot[b][d]) begin
          drain_row  = wb_row_q[b][d];
          drain_data = wb_data_q[b][d];
        end
      end
    end

    always_comb begin
      ram_req   = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = rd_set_i[SET_W-1:BANK_W];
      ram_wdata = drain_data;
      if (!init_done_q) begin
        ram_req   = (pwr_i == PWR_ON);
        ram_we    = 1'b1;
        ram_addr  = init_row_q;
        ram_wdata = '0;
      end else if (bank_read[b]) begin
        ram_req = 1'b1;
      end else if (bank_drain[b]) begin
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
        .rdata_o(bank_rdata[b])
    );
  end

  // Read data, forwarded from the buffer when the row is still there
  bank_t                   rd_bank_q;
  row_idx_t                rd_row_q;
  logic                    rd_fire_q;
  logic     [WB_DEPTH-1:0] fwd_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
      rd_row_q  <= '0;
      rd_fire_q <= 1'b0;
    end else begin
      rd_fire_q <= rd_fire;
      if (rd_fire) begin
        rd_bank_q <= rd_bank;
        rd_row_q  <= rd_set_i[SET_W-1:BANK_W];
      end
    end
  end

  always_comb begin
    rd_row_o = bank_rdata[rd_bank_q];
    for (int unsigned d = 0; d < WB_DEPTH; d++) begin
      fwd_hit[d] = wb_valid_q[rd_bank_q][d] && (wb_row_q[rd_bank_q][d] == rd_row_q);
      if (fwd_hit[d]) begin
        rd_row_o = wb_data_q[rd_bank_q][d];
      end
    end
  end

  assign busy_o = !init_done_q || (fly_valid_q != '0) || wr_valid_q || (wb_valid_q != '0);

  // Invariants
  `SHN_ASSERT(
      a_wr_follows_read,
      wr_valid_i |-> fly_valid_q[WR_LAT-1] && (fly_bank_q[WR_LAT-1] == wr_set_i[BANK_W-1:0]),
      clk_i, rst_ni)
  `SHN_ASSERT(a_fwd_one_copy, rd_fire_q |-> $onehot0(fwd_hit), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_rd_before_init, rd_valid_i && rd_ready_o && !init_done_q, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_wr_before_init, wr_valid_i && !init_done_q, clk_i, rst_ni)

  `SHN_ASSERT_NEVER(a_wb_overflow, wb_overflow != '0, clk_i, rst_ni)

  for (genvar b = 0; b < BANKS; b++) begin : g_check
    for (genvar d = 1; d < WB_DEPTH; d++) begin : g_pair
      for (genvar e = 0; e < d; e++) begin : g_other
        `SHN_ASSERT(a_wb_unique_row,
                    wb_valid_q[b][d] && wb_valid_q[b][e] |-> (wb_row_q[b][d] != wb_row_q[b][e]),
                    clk_i, rst_ni)
      end
    end
  end

endmodule
