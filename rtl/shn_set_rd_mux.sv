// Read data of the set array, from the bank read in the cycle before
module shn_set_rd_mux #(
    parameter int unsigned ROW_W = 64,
    parameter int unsigned BANKS = 8,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rd_fire_i,
    input  logic [BANK_W-1:0]           rd_bank_i,
    input  logic [BANKS-1:0][ROW_W-1:0] bank_data_i,
    output logic [ROW_W-1:0]            rd_row_o
);

  logic [BANK_W-1:0] rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_fire_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  assign rd_row_o = bank_data_i[rd_bank_q];

endmodule
