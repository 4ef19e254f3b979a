// Back-invalidation and flush allocations against the hazard CAM's victim-search rule
module shn_hnf_cam_check
  import shn_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         alloc_valid_i,
    input shn_trk_alloc_t               alloc_i,
    input logic [N_TRK-1:0]             busy_i,
    input logic [N_TRK-1:0][LINE_W-1:0] line_i,
    input logic [N_TRK-1:0][N_TRK-1:0]  older_i,
    input logic [N_TRK-1:0]             decided_i
);

  `include "shn_assert.svh"

  logic [LINE_W-1:0] alloc_line;
  logic              bi_alloc;
  logic              flush_alloc;
  logic [ N_TRK-1:0] line_busy;
  logic [ N_TRK-1:0] after_source;

  assign alloc_line  = alloc_i.req.addr[PA_W-1:LINE_OFS_W];
  assign bi_alloc    = alloc_valid_i && alloc_i.kind == TRK_BACK_INV;
  assign flush_alloc = alloc_valid_i && alloc_i.kind == TRK_FLUSH;

  // Busy trackers of the allocated line, one retiring now included, and the trackers allocated
  // after the tracker whose pass decides now
  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      line_busy[t]    = busy_i[t] && line_i[t] == alloc_line;
      after_source[t] = 1'b0;
      for (int unsigned s = 0; s < N_TRK; s++) begin
        after_source[t] |= decided_i[s] && older_i[s][t];
      end
    end
  end

  // The evicting pass decides in the cycle its back-invalidation is allocated, on another line
  `SHN_ASSERT(a_cam_bi_source, bi_alloc |-> decided_i != '0 && (decided_i & line_busy) == '0,
              clk_i, rst_ni)
  `SHN_ASSERT(a_cam_bi_younger, bi_alloc |-> (line_busy & ~after_source) == '0, clk_i, rst_ni)

  // The flush walk's search matches every tracker
  `SHN_ASSERT(a_cam_flush_line_idle, flush_alloc |-> line_busy == '0, clk_i, rst_ni)

endmodule

// Bound from here, as the pass monitor is, so that the gate-level runs leave it out
bind shn_hnf_tb shn_hnf_cam_check u_cam_check (
    .clk_i        (node_clk),
    .rst_ni       (node_rst_n),
    .alloc_valid_i(u_dut.u_poc.alloc_take),
    .alloc_i      (u_dut.u_poc.alloc_i),
    .busy_i       (u_dut.u_poc.busy),
    .line_i       (u_dut.u_poc.line),
    .older_i      (u_dut.u_poc.trk_older),
    .decided_i    (u_dut.u_poc.decided)
);
