// Round-robin arbiter with a yielding class: requesters in yield_i win only when no requester
// in req_i is waiting. Both classes share one pointer, which moves past the winner when
// advance_i is high. Each class is searched on its own and the class is chosen last, so the
// choice of class adds no depth before the search.
module shn_rr_arb_yield #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic [    N-1:0] yield_i,
    input  logic             advance_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);

  `include "shn_assert.svh"

  // Bits at or below each position, ORed, in log2(N) levels
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned shift = 1; shift < N; shift *= 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  logic [N-1:0] mask_q;

  // First requester at or above the pointer in one class, else the first of the class
  function automatic logic [2*N-1:0] search(logic [N-1:0] bits, logic [N-1:0] mask);
    logic [N-1:0] masked;
    logic [N-1:0] reached;
    logic [N-1:0] grant;
    masked  = bits & mask;
    reached = (masked != '0) ? prefix_or(masked) : prefix_or(bits);
    grant   = ((masked != '0) ? masked : bits) & ~(reached << 1);
    return {reached, grant};
  endfunction

  logic [N-1:0] reached_req;
  logic [N-1:0] gnt_req;
  logic [N-1:0] reached_yield;
  logic [N-1:0] gnt_yield;
  logic         any_req;

  assign {reached_req, gnt_req} = search(req_i, mask_q);
  assign {reached_yield, gnt_yield} = search(yield_i, mask_q);
  assign any_req = (req_i != '0);
  assign gnt_o = any_req ? gnt_req : gnt_yield;
  assign gnt_valid_o = any_req || (yield_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
    end
  end

  // Requesters above the winner keep priority next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= (any_req ? reached_req : reached_yield) << 1;
    end
  end

  `SHN_ASSERT(a_arb_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_in_req, (gnt_o & ~(any_req ? req_i : yield_i)) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_valid, gnt_valid_o == (gnt_o != '0), clk_i, rst_ni)

endmodule
