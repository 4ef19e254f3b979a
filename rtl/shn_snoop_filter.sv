// Snoop filter array: lookup, NRU victim choice and update for the tag pipeline
//
// The SF follows the pipeline stage by stage. A lookup accepted with the pass at P0 reads its set,
// the row is registered at the end of P1, and in P2 the compare and the victim choice (under the
// lock mask the pipeline supplies in that cycle) run on the registered row. The row is kept for P3,
// where the pipeline's update of one way is merged into it, NRU bits are cleared when needed, and the
// whole row goes back through the bank's write buffer. The array and the lookup logic
// (shn_sf_lookup) are modules of their own, so that the layout can take each alone.
module shn_snoop_filter
  import shn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  shn_pwr_e                    sf_pwr_i,
    input  logic                        lk_valid_i,
    output logic                        lk_ready_o,
    input  logic          [ LINE_W-1:0] lk_line_i,
    input  logic          [SF_WAYS-1:0] lock_mask_i,
    output logic                        lk_hit_o,
    output logic          [  WAY_W-1:0] lk_way_o,
    output shn_sf_entry_t               lk_entry_o,
    output logic                        lk_all_used_o,
    output logic                        vic_valid_o,
    output logic                        vic_none_o,
    output logic          [  WAY_W-1:0] vic_way_o,
    output shn_sf_entry_t               vic_entry_o,
    output logic          [ LINE_W-1:0] vic_line_o,
    input  logic                        upd_valid_i,
    input  logic          [ LINE_W-1:0] upd_line_i,
    input  logic          [  WAY_W-1:0] upd_way_i,
    input  shn_sf_entry_t               upd_entry_i,
    output logic                        init_done_o,
    output logic                        busy_o
);

  localparam int unsigned ROW_W = $bits(shn_sf_row_t);

  // Array
  logic [SF_SET_W-1:0] lk_set;
  logic [SF_SET_W-1:0] upd_set;
  logic [   ROW_W-1:0] rd_row;
  logic [   ROW_W-1:0] upd_row;
  logic                array_busy;

  shn_set_array #(
      .ROW_W (ROW_W),
      .SETS  (SF_SETS),
      .BANKS (SF_BANKS),
      .WR_LAT(3)
  ) u_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pwr_i      (sf_pwr_i),
      .rd_valid_i (lk_valid_i),
      .rd_ready_o (lk_ready_o),
      .rd_set_i   (lk_set),
      .rd_row_o   (rd_row),
      .wr_valid_i (upd_valid_i),
      .wr_set_i   (upd_set),
      .wr_row_i   (upd_row),
      .init_done_o(init_done_o),
      .busy_o     (array_busy)
  );

  // Lookup, victim and update
  shn_sf_lookup u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lk_valid_i   (lk_valid_i),
      .lk_ready_i   (lk_ready_o),
      .lk_line_i    (lk_line_i),
      .lk_set_o     (lk_set),
      .lock_mask_i  (lock_mask_i),
      .lk_hit_o     (lk_hit_o),
      .lk_way_o     (lk_way_o),
      .lk_entry_o   (lk_entry_o),
      .lk_all_used_o(lk_all_used_o),
      .vic_valid_o  (vic_valid_o),
      .vic_none_o   (vic_none_o),
      .vic_way_o    (vic_way_o),
      .vic_entry_o  (vic_entry_o),
      .vic_line_o   (vic_line_o),
      .upd_valid_i  (upd_valid_i),
      .upd_line_i   (upd_line_i),
      .upd_way_i    (upd_way_i),
      .upd_entry_i  (upd_entry_i),
      .upd_set_o    (upd_set),
      .upd_row_o    (upd_row),
      .rd_row_i     (rd_row),
      .array_busy_i (array_busy),
      .busy_o       (busy_o)
  );

endmodule
