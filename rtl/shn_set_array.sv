// Banked single-port set array with a write buffer in front of each bank
//
// A set is one row of bank (set % BANKS). A read returns its row the next cycle and takes a buffered
// write to that row in preference to the RAM. Each write is registered once and then goes into its
// bank's buffer, which drains into the RAM in cycles when the bank is not read. Every write belongs
// to the read made WR_LAT cycles earlier, so a read is refused while the buffer plus the writes
// still owed by reads in flight could overflow. The banks with their buffers (shn_set_bank), the
// control with the write register and refusal rule (shn_set_ctrl) and the read-data multiplexer
// (shn_set_rd_mux) are modules of their own, so that the layout can take each part alone.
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

  typedef logic [ROW_IDX_W-1:0] row_idx_t;

  // Control
  logic                            rd_fire;
  row_idx_t                        fwd_row;
  row_idx_t                        wr_row_idx;
  logic     [ROW_W-1:0]            wr_data;
  logic     [BANKS-1:0]            bank_read;
  logic     [BANKS-1:0]            bank_write;
  logic     [BANKS-1:0][OCC_W-1:0] buffer_claim;
  logic     [BANKS-1:0]            bank_pending;
  logic     [BANKS-1:0][ROW_W-1:0] bank_rdata;
  logic                            init_done;
  row_idx_t                        init_row;

  shn_set_ctrl #(
      .ROW_W   (ROW_W),
      .SETS    (SETS),
      .BANKS   (BANKS),
      .WB_DEPTH(WB_DEPTH),
      .WR_LAT  (WR_LAT)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pwr_i         (pwr_i),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready_o),
      .rd_fire_o     (rd_fire),
      .rd_set_i      (rd_set_i),
      .fwd_row_o     (fwd_row),
      .wr_valid_i    (wr_valid_i),
      .wr_set_i      (wr_set_i),
      .wr_row_i      (wr_row_i),
      .wr_row_idx_o  (wr_row_idx),
      .wr_data_o     (wr_data),
      .bank_read_o   (bank_read),
      .bank_write_o  (bank_write),
      .buffer_claim_i(buffer_claim),
      .bank_pending_i(bank_pending),
      .init_done_o   (init_done),
      .init_row_o    (init_row),
      .busy_o        (busy_o)
  );

  assign init_done_o = init_done;

  // Banks, each with its own write buffer
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    shn_set_bank #(
        .ROW_W   (ROW_W),
        .ROWS    (ROWS),
        .WB_DEPTH(WB_DEPTH),
        .CLAIM_W (OCC_W)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .pwr_i      (pwr_i),
        .init_done_i(init_done),
        .init_row_i (init_row),
        .rd_i       (bank_read[b]),
        .rd_row_i   (rd_set_i[SET_W-1:BANK_W]),
        .fwd_row_i  (fwd_row),
        .rd_data_o  (bank_rdata[b]),
        .wr_i       (bank_write[b]),
        .wr_row_i   (wr_row_idx),
        .wr_data_i  (wr_data),
        .claim_o    (buffer_claim[b]),
        .pending_o  (bank_pending[b])
    );
  end

  // Read data
  shn_set_rd_mux #(
      .ROW_W(ROW_W),
      .BANKS(BANKS)
  ) u_rd_mux (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_fire_i  (rd_fire),
      .rd_bank_i  (rd_set_i[BANK_W-1:0]),
      .bank_data_i(bank_rdata),
      .rd_row_o   (rd_row_o)
  );

endmodule
