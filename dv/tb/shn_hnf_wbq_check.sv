// Wait of back-invalidations for the kept write-back queue entry against its bound
module shn_hnf_wbq_check
  import shn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [N_TRK-1:0] bi_wait_i,
    input logic             turn_valid_i,
    input logic [TRK_W-1:0] turn_i,
    input logic             wbq_full_i
);

  `include "shn_assert.svh"

  // Only cycles in which the queue has a free entry count, because a full queue waits for memory.
  // A woken holder can be issued behind every other woken tracker, hence one cycle per tracker
  // and 16 for the wake and the pipeline.
  localparam int unsigned TURN_CYCLES = N_TRK + 16;
  localparam int unsigned BI_WAIT_CYCLES = N_TRK * TURN_CYCLES;
  localparam int unsigned WAIT_W = $clog2(BI_WAIT_CYCLES + 2);

  logic                         bi_wait_any;
  logic                         turn_served;
  logic [WAIT_W-1:0]            turn_cycles_q;
  logic [N_TRK-1:0][WAIT_W-1:0] wait_cycles_q;
  logic [N_TRK-1:0][   TRK_W:0] wait_turns_q;

  assign bi_wait_any = (bi_wait_i != '0);
  assign turn_served = turn_valid_i && !bi_wait_i[turn_i];

  // Cycles of the current turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_cycles_q <= '0;
    end else if (!turn_valid_i || turn_served) begin
      turn_cycles_q <= '0;
    end else if (!wbq_full_i && (turn_cycles_q != '1)) begin
      turn_cycles_q <= turn_cycles_q + 1'b1;
    end
  end

  `SHN_ASSERT(a_bi_turn_bound, turn_cycles_q <= WAIT_W'(TURN_CYCLES), clk_i, rst_ni)

  // Cycles and other trackers' turns of each waiting back-invalidation
  for (genvar t = 0; t < N_TRK; t++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_cycles_q[t] <= '0;
        wait_turns_q[t]  <= '0;
      end else if (!bi_wait_i[t]) begin
        wait_cycles_q[t] <= '0;
        wait_turns_q[t]  <= '0;
      end else begin
        if (!wbq_full_i && (wait_cycles_q[t] != '1)) begin
          wait_cycles_q[t] <= wait_cycles_q[t] + 1'b1;
        end
        if (turn_served && (turn_i != TRK_W'(t)) && (wait_turns_q[t] != '1)) begin
          wait_turns_q[t] <= wait_turns_q[t] + 1'b1;
        end
      end
    end

    `SHN_ASSERT(a_bi_wait_bound, wait_cycles_q[t] <= WAIT_W'(BI_WAIT_CYCLES), clk_i, rst_ni)
    `SHN_ASSERT(a_bi_wait_turns, wait_turns_q[t] < (TRK_W + 1)'(N_TRK), clk_i, rst_ni)
  end

  `SHN_COVER(c_bi_turn_passed, turn_served && bi_wait_any, clk_i, rst_ni)

endmodule

// Bound at the top level only, because the bound holds only while every waiting tracker asks
// for its pass when woken, which the pipeline's own testbench does not model
bind shn_hnf_tb shn_hnf_wbq_check u_wbq_check (
    .clk_i       (node_clk),
    .rst_ni      (node_rst_n),
    .bi_wait_i   (u_dut.u_pipe.u_commit.u_bi_turn.bi_wait_q),
    .turn_valid_i(u_dut.u_pipe.u_commit.u_bi_turn.turn_valid_q),
    .turn_i      (u_dut.u_pipe.u_commit.u_bi_turn.turn_q),
    .wbq_full_i  (u_dut.u_pipe.wbq_full_i)
);
