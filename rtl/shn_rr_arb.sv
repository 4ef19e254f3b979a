// Round-robin arbiter; the pointer moves past the winner when advance_i is high
module shn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);

  `include "shn_assert.svh"

  // Bits at or reached each position, ORed. The doubling steps keep this log2(N) gates deep,
  // where the usual x & (~x + 1) becomes an N-bit carry chain at 64 requesters.
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned shift = 1; shift < N; shift *= 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] reached_masked;
  logic [N-1:0] reached_any;
  logic [N-1:0] reached;

  assign masked_req = req_i & mask_q;
  assign reached_masked = prefix_or(masked_req);
  assign reached_any = prefix_or(req_i);

  // Lowest set bit, first among requesters at or above the pointer
  assign reached = (masked_req != '0) ? reached_masked : reached_any;
  assign gnt_o = ((masked_req != '0) ? masked_req : req_i) & ~(reached << 1);
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
    end
  end

  // Requesters above the winner keep priority next time. The prefix of the set the winner came
  // from has its first bit at the winner, so it gives the new mask without a second prefix.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= reached << 1;
    end
  end

  `SHN_ASSERT(a_arb_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_in_req, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_valid, gnt_valid_o == (gnt_o != '0), clk_i, rst_ni)

endmodule
