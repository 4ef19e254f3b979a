// Error record merge of the two data-array read pipelines
//
// Input 0 goes out first; input 1 waits in one holding slot when both arrive together. A third
// record arriving while the slot is full is dropped, which takes errors in both pipelines in three
// consecutive cycles.
module shn_slc_data_err
  import shn_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic         [1:0] valid_i,
    input  shn_err_rec_t [1:0] rec_i,
    output logic               valid_o,
    output shn_err_rec_t       rec_o
);

  `include "shn_assert.svh"

  logic         hold_valid_q;
  shn_err_rec_t hold_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o      <= 1'b0;
      rec_o        <= '0;
      hold_valid_q <= 1'b0;
      hold_rec_q   <= '0;
    end else begin
      valid_o <= valid_i[0] || valid_i[1] || hold_valid_q;
      if (valid_i[0]) begin
        rec_o <= rec_i[0];
        if (valid_i[1] && !hold_valid_q) begin
          hold_valid_q <= 1'b1;
          hold_rec_q   <= rec_i[1];
        end
      end else if (hold_valid_q) begin
        rec_o <= hold_rec_q;
        hold_valid_q <= valid_i[1];
        hold_rec_q <= rec_i[1];
      end else if (valid_i[1]) begin
        rec_o <= rec_i[1];
      end
    end
  end

  `SHN_COVER(c_err_both, valid_i == 2'b11, clk_i, rst_ni)

endmodule
