// Round-robin arbiter of the memory read slots, with a yielding class: requesters in yield_i win
// only when no requester in req_i is waiting. Both classes share one pointer, which moves past the
// winner when advance_i is high. Each of the four searches (each class above the pointer, and from
// the bottom) is a balanced tree that carries the lowest requester's index and data up to its
// root, so the winner's data (gnt_data_o) leaves after log2(N) select levels.
module shn_mem_rd_arb #(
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
  localparam int unsigned LEAVES = 1 << IDX_W;

  logic [N-1:0]                          mask;

  // Searches. Node k of a tree has the children 2k and 2k + 1, and leaf i is node LEAVES + i,
  // so the left child always holds the lower requesters.
  logic [  3:0][       N-1:0]            set;
  logic [  3:0][2*LEAVES-1:0]            tree_any;
  logic [  3:0][2*LEAVES-1:0][IDX_W-1:0] tree_idx;
  logic [  3:0][2*LEAVES-1:0][    W-1:0] tree_data;
  logic [  3:0]                          any;
  logic [  3:0]                          choose;

  assign set[REQ_HIGH]   = req_i & mask;
  assign set[REQ_ALL]    = req_i;
  assign set[YIELD_HIGH] = yield_i & mask;
  assign set[YIELD_ALL]  = yield_i;

  always_comb begin
    tree_any  = '0;
    tree_idx  = '0;
    tree_data = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      for (int unsigned i = 0; i < N; i++) begin
        tree_any[s][LEAVES+i]  = set[s][i];
        tree_idx[s][LEAVES+i]  = IDX_W'(i);
        tree_data[s][LEAVES+i] = data_i[i];
      end
      for (int unsigned k = LEAVES - 1; k >= 1; k--) begin
        tree_any[s][k]  = tree_any[s][2*k] || tree_any[s][2*k+1];
        tree_idx[s][k]  = tree_any[s][2*k] ? tree_idx[s][2*k] : tree_idx[s][2*k+1];
        tree_data[s][k] = tree_any[s][2*k] ? tree_data[s][2*k] : tree_data[s][2*k+1];
      end
      any[s] = tree_any[s][1];
    end
  end

  // The one search that wins
  assign choose[REQ_HIGH] = any[REQ_HIGH];
  assign choose[REQ_ALL] = !any[REQ_HIGH] && any[REQ_ALL];
  assign choose[YIELD_HIGH] = !any[REQ_ALL] && any[YIELD_HIGH];
  assign choose[YIELD_ALL] = !any[REQ_ALL] && !any[YIELD_HIGH] && any[YIELD_ALL];

  always_comb begin
    gnt_data_o = '0;
    gnt_idx_o  = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      gnt_data_o |= choose[s] ? tree_data[s][1] : '0;
      gnt_idx_o |= choose[s] ? tree_idx[s][1] : '0;
    end
  end

  assign gnt_valid_o = any[REQ_ALL] || any[YIELD_ALL];

  // A leaf is its search's first requester when every left sibling on its way to the root is
  // empty. This gives the grant from the tree's own nodes, beside the index and not after it.
  logic [3:0][N-1:0] first;

  always_comb begin
    for (int unsigned s = 0; s < 4; s++) begin
      for (int unsigned i = 0; i < N; i++) begin
        first[s][i] = set[s][i];
        for (int unsigned level = 0; level < IDX_W; level++) begin
          if (((LEAVES + i) >> level) % 2 == 1) begin
            first[s][i] = first[s][i] && !tree_any[s][((LEAVES+i)>>level)-1];
          end
        end
      end
    end
  end

  always_comb begin
    gnt_o = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      gnt_o |= choose[s] ? first[s] : '0;
    end
  end

  // Requesters above the winner keep priority next time. We keep the winner's index and decode
  // the mask in the next cycle, because the decode then runs beside the late requests instead of
  // after the trees.
  logic             last_valid_q;
  logic [IDX_W-1:0] last_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_idx_q   <= '0;
    end else if (advance_i && gnt_valid_o) begin
      last_valid_q <= 1'b1;
      last_idx_q   <= gnt_idx_o;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      mask[i] = !last_valid_q || (IDX_W'(i) > last_idx_q);
    end
  end

  `SHN_ASSERT(a_arb_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_in_req, (gnt_o & ~(any[REQ_ALL] ? req_i : yield_i)) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_valid, gnt_valid_o == (gnt_o != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_idx, !gnt_valid_o || (gnt_o == (N'(1) << gnt_idx_o)), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_data, !gnt_valid_o || (gnt_data_o == data_i[gnt_idx_o]), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_choose_onehot, $onehot0(choose), clk_i, rst_ni)

  // A search above the pointer wins whenever its class is chosen and it found a requester
  `SHN_ASSERT(a_arb_high_first,
              (any[REQ_HIGH] || (!any[REQ_ALL] && any[YIELD_HIGH])) |-> mask[gnt_idx_o], clk_i,
              rst_ni)

endmodule
