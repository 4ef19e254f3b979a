// Round-robin arbiter with a yielding class: requesters in yield_i win only when no requester
// in req_i is waiting. Both classes share one pointer, which moves past the winner when
// advance_i is high. The four searches (each class at or above the pointer, and from the
// bottom) run side by side and one select picks among them at the end, also for the winner's
// data (gnt_data_o) and index, so that no wide select or encoder sits after the search.
module shn_rr_arb_yield #(
    parameter int unsigned N = 4,
    parameter int unsigned W = 1,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [    N-1:0]        req_i,
    input  logic [    N-1:0]        yield_i,
    input  logic [    N-1:0][W-1:0] data_i,
    input  logic                    advance_i,
    output logic [    N-1:0]        gnt_o,
    output logic [IDX_W-1:0]        gnt_idx_o,
    output logic [    W-1:0]        gnt_data_o,
    output logic                    gnt_valid_o
);

  `include "shn_assert.svh"

  localparam int unsigned REQ_HIGH = 0;
  localparam int unsigned REQ_ALL = 1;
  localparam int unsigned YIELD_HIGH = 2;
  localparam int unsigned YIELD_ALL = 3;

  // Bits at or below each position, ORed, in log2(N) levels
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned shift = 1; shift < N; shift *= 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  logic [N-1:0]        mask_q;

  // Searches
  logic [3:0][    N-1:0] set;
  logic [3:0][    N-1:0] reached;
  logic [3:0][    N-1:0] first;
  logic [3:0][    W-1:0] data;
  logic [3:0][IDX_W-1:0] index;
  logic [3:0]            any;
  logic [3:0]            choose;

  assign set[REQ_HIGH]   = req_i & mask_q;
  assign set[REQ_ALL]    = req_i;
  assign set[YIELD_HIGH] = yield_i & mask_q;
  assign set[YIELD_ALL]  = yield_i;

  always_comb begin
    for (int unsigned s = 0; s < 4; s++) begin
      reached[s] = prefix_or(set[s]);
      first[s] = set[s] & ~(reached[s] << 1);
      any[s] = (set[s] != '0);
      data[s] = '0;
      index[s] = '0;
      for (int unsigned i = 0; i < N; i++) begin
        data[s] |= first[s][i] ? data_i[i] : '0;
        index[s] |= first[s][i] ? IDX_W'(i) : '0;
      end
    end
  end

  // The one search that wins
  assign choose[REQ_HIGH] = any[REQ_HIGH];
  assign choose[REQ_ALL] = !any[REQ_HIGH] && any[REQ_ALL];
  assign choose[YIELD_HIGH] = !any[REQ_ALL] && any[YIELD_HIGH];
  assign choose[YIELD_ALL] = !any[REQ_ALL] && !any[YIELD_HIGH] && any[YIELD_ALL];

  always_comb begin
    gnt_o = '0;
    gnt_data_o = '0;
    gnt_idx_o = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      gnt_o |= choose[s] ? first[s] : '0;
      gnt_data_o |= choose[s] ? data[s] : '0;
      gnt_idx_o |= choose[s] ? index[s] : '0;
    end
  end

  assign gnt_valid_o = any[REQ_ALL] || any[YIELD_ALL];

  // Requesters above the winner keep priority next time. The prefix of the set the winner came
  // from has its first bit at the winner, so it gives the new mask.
  logic [N-1:0] mask_d;

  always_comb begin
    mask_d = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      mask_d |= choose[s] ? (reached[s] << 1) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= mask_d;
    end
  end

  `SHN_ASSERT(a_arb_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_in_req, (gnt_o & ~(any[REQ_ALL] ? req_i : yield_i)) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_valid, gnt_valid_o == (gnt_o != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_idx, !gnt_valid_o || (gnt_o == (N'(1) << gnt_idx_o)), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_choose_onehot, $onehot0(choose), clk_i, rst_ni)

endmodule
