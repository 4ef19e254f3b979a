// Turns of the back-invalidations for the kept write-back queue entry
//
// The last free write-back queue entry is kept for a back-invalidation's completing pass. Once its
// line's older write has retired, it would otherwise lose every freed entry to passes that are
// already in the pipeline, and its wait would have no bound. Back-invalidations that found no entry
// take the kept entry in turn, by tracker number after the one served last. Without turns a younger
// back-invalidation that happens to be in P3 first takes it, and a stream of them can hold one off
// for ever.
module shn_bi_turn
  import shn_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    pass_valid_i,
    input  logic                    bi_i,
    input  logic        [TRK_W-1:0] trk_i,
    input  logic                    wbq_full_i,
    input  logic                    wbq_nearly_full_i,
    output logic                    full_o,
    input  shn_replay_e             replay_i,
    output logic                    wait_any_o,
    output logic                    turn_mine_o,
    output logic                    wake_valid_o,
    output logic        [TRK_W-1:0] wake_trk_o,
    output logic                    busy_o
);

  `include "shn_assert.svh"

  logic [N_TRK-1:0] bi_wait_q;
  logic             bi_served;
  logic             turn_valid_q;
  logic [TRK_W-1:0] turn_q;
  logic [N_TRK-1:0] above_q;
  logic             turn_held;
  logic             turn_load;
  logic             turn_pool_any;
  logic [TRK_W-1:0] turn_next_idx;

  assign wait_any_o = (bi_wait_q != '0);
  assign turn_held = turn_valid_q && bi_wait_q[turn_q];
  assign turn_mine_o = turn_held && (turn_q == trk_i);

  // In the cycle after its holder is served the turn still names it. Every waiter treats the
  // turn as held by another then, the old holder too.
  assign full_o = !bi_i ? wbq_nearly_full_i
                : wbq_full_i || (wbq_nearly_full_i && wait_any_o && !turn_mine_o);

  // Waiting back-invalidations
  assign bi_served = pass_valid_i && bi_i && (replay_i == RPL_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_wait_q <= '0;
    end else if (pass_valid_i && bi_i) begin
      if (replay_i == RPL_WBQ_FULL) begin
        bi_wait_q[trk_i] <= 1'b1;
      end else if (bi_served) begin
        bi_wait_q[trk_i] <= 1'b0;
      end
    end
  end

  // A turn ends on the level of its holder's cleared bit, whatever cleared it, because a waiter
  // can take an entry out of turn while two are free. The search leaves out a waiter served in
  // this cycle, so a new holder still waits when its turn starts.
  //
  // The decision's replay comes late, so we search twice from registers, once with the P3
  // tracker's bit and once without it, and let bi_served pick one. Only the choice is behind the
  // decision, not the 64-bit search.
  logic [1:0][N_TRK-1:0] search_pool;
  logic [1:0]            search_any;
  logic [1:0][TRK_W-1:0] search_idx;

  always_comb begin
    search_pool[0] = bi_wait_q;
    search_pool[1] = bi_wait_q;
    search_pool[1][trk_i] = 1'b0;
  end

  for (genvar k = 0; k < 2; k++) begin : g_turn_search
    logic [N_TRK-1:0] after;
    logic [N_TRK-1:0] next;

    always_comb begin
      after = search_pool[k] & above_q;
      next  = (after != '0) ? after : search_pool[k];
    end

    // Lowest waiter of next, by a tree of pairwise choices rather than a chain over the trackers
    always_comb begin
      logic [N_TRK-1:0]            any;
      logic [N_TRK-1:0][TRK_W-1:0] idx;
      any = next;
      idx = '0;
      for (int unsigned level = 0; level < TRK_W; level++) begin
        for (int unsigned n = 0; n < (N_TRK >> (level + 1)); n++) begin
          idx[n] = any[2*n] ? idx[2*n] : (idx[2*n+1] | TRK_W'(1 << level));
          any[n] = any[2*n] || any[2*n+1];
        end
      end
      search_idx[k] = any[0] ? idx[0] : '0;
    end

    assign search_any[k] = (search_pool[k] != '0);
  end

  assign turn_pool_any = bi_served ? search_any[1] : search_any[0];
  assign turn_next_idx = bi_served ? search_idx[1] : search_idx[0];

  assign turn_load = !turn_held;

  // The trackers above the holder are kept as a mask beside turn_q, so that the search starts
  // from a register instead of 64 compares with turn_q
  logic [N_TRK-1:0] above_next;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      above_next[t] = (TRK_W'(t) > turn_next_idx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= 1'b0;
      turn_q <= '0;
      above_q <= '1 << 1;
    end else if (turn_load) begin
      turn_valid_q <= turn_pool_any;
      if (turn_pool_any) begin
        turn_q  <= turn_next_idx;
        above_q <= above_next;
      end
    end
  end

  // The new holder may be asleep after a replay that found the turn held by another
  assign wake_valid_o = turn_load && turn_pool_any;
  assign wake_trk_o = turn_next_idx;

  assign busy_o = (turn_valid_q && !turn_held) || (!turn_valid_q && wait_any_o);

`ifndef SHN_NO_SVA
  // Turn advance as a circular distance from the old holder, for a_wbq_turn_advance
  logic             turn_moved_q;
  logic [TRK_W-1:0] turn_from_q;
  logic [N_TRK-1:0] turn_pool_q;
  logic [  TRK_W:0] turn_distance;
  logic             turn_skipped;
  logic [N_TRK-1:0] turn_above;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_moved_q <= 1'b0;
      turn_from_q  <= '0;
      turn_pool_q  <= '0;
    end else begin
      turn_moved_q <= wake_valid_o;
      turn_from_q  <= turn_q;
      turn_pool_q  <= bi_served ? search_pool[1] : search_pool[0];
    end
  end

  always_comb begin
    turn_distance = {1'b0, turn_q - turn_from_q};
    if (turn_distance == '0) begin
      turn_distance = (TRK_W + 1)'(N_TRK);
    end
    for (int unsigned t = 0; t < N_TRK; t++) begin
      turn_above[t] = (TRK_W'(t) > turn_q);
    end
    turn_skipped = 1'b0;
    for (int unsigned d = 1; d < N_TRK; d++) begin
      if (((TRK_W + 1)'(d) < turn_distance) && turn_pool_q[TRK_W'(turn_from_q+TRK_W'(d))]) begin
        turn_skipped = 1'b1;
      end
    end
  end
`endif

  // Assertions

  // A holder that finds a free entry never replays for want of one. Other replays may still hit it.
  `SHN_ASSERT(a_wbq_turn_taken,
              pass_valid_i && bi_i && turn_mine_o && !wbq_full_i |-> replay_i != RPL_WBQ_FULL,
              clk_i, rst_ni)
  // A turn names a waiting tracker, except in the one cycle after its holder is served
  // Each advance lands on the first waiter after the old holder, by tracker number
  `SHN_ASSERT(a_wbq_turn_advance,
              turn_moved_q |-> turn_valid_q && turn_pool_q[turn_q] && !turn_skipped, clk_i, rst_ni)
  `SHN_ASSERT(a_turn_above, above_q == turn_above, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_turn_waits,
              turn_valid_q && !bi_wait_q[turn_q] |=> !turn_valid_q || bi_wait_q[turn_q], clk_i,
              rst_ni)

endmodule
