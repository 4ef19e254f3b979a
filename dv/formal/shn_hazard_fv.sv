// Hazard CAM at four trackers with back-invalidations: one head a line, chain order, bounded wait
module shn_hazard_fv
  import shn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             alloc_valid_i,
    input logic [TRK_W-1:0] alloc_trk_i,
    input logic [      1:0] alloc_line_sel_i,
    // The allocation is a back-invalidation, taken by the deciding pass of tracker bi_src_i
    input logic             alloc_bi_i,
    input logic [TRK_W-1:0] bi_src_i,
    input logic [N_TRK-1:0] decided_i,
    input logic [N_TRK-1:0] retire_i
);

  // Longest time a head keeps its line, assumed of the environment
  localparam int unsigned HOLD = 3;
  // Longest wait of a tracker behind its line, proved below
  localparam int unsigned WAIT_BOUND = (N_TRK - 1) * (HOLD + 2);

  logic [ N_TRK-1:0]             busy_q;
  logic [ N_TRK-1:0][LINE_W-1:0] line_q;
  logic [ N_TRK-1:0][       4:0] wait_cnt_q;
  logic [ N_TRK-1:0][       1:0] head_cnt_q;
  // Trackers allocated before tracker t and still busy, of any line
  logic [ N_TRK-1:0][ N_TRK-1:0] older_q;
  // Trackers of t's line that must act before t: older requests, and a back-invalidation
  // placed in front of t
  logic [ N_TRK-1:0][ N_TRK-1:0] ahead_q;
  logic [ N_TRK-1:0]             decided_q;
  logic [ N_TRK-1:0]             bi_q;
  logic [ N_TRK-1:0]             head;
  logic [       1:0]             vcam_hit;
  logic                          pass_demoted;
  logic                          alloc_head;
  logic [LINE_W-1:0]             alloc_line;
  logic                          alloc_bi;
  logic [ N_TRK-1:0]             same_line;

  // Two distinct line addresses are enough for every collision
  assign alloc_line = LINE_W'(alloc_line_sel_i[0]);
  assign alloc_bi   = alloc_valid_i && alloc_bi_i;

  always_comb begin
    for (int unsigned u = 0; u < N_TRK; u++) begin
      same_line[u] = busy_q[u] && !retire_i[u] && (line_q[u] == alloc_line);
    end
  end

  shn_hazard_cam u_cam (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_trk_i    (alloc_trk_i),
      .alloc_line_i   (alloc_line),
      .busy_i         (busy_q),
      .retire_i       (retire_i),
      .line_i         (line_q),
      .head_o         (head),
      .alloc_head_o   (alloc_head),
      .vcam_valid_i   (2'b00),
      .vcam_line_i    ('0),
      .vcam_pass_i    (1'b0),
      .vcam_next_trk_i('0),
      .vcam_hit_o     (vcam_hit),
      .pass_demoted_o (pass_demoted),
      .older_i        ('0),
      .alloc_decided_i(alloc_bi),
      .decided_i      (decided_i)
  );

  // Tracker pool around the CAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      line_q     <= '0;
      wait_cnt_q <= '0;
      head_cnt_q <= '0;
      older_q    <= '0;
      ahead_q    <= '0;
      decided_q  <= '0;
      bi_q       <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (retire_i[t]) begin
          busy_q[t] <= 1'b0;
        end
        if (decided_i[t]) begin
          decided_q[t] <= 1'b1;
        end
        wait_cnt_q[t] <= (busy_q[t] && !head[t] && (wait_cnt_q[t] != '1)) ? wait_cnt_q[t] + 5'd1 :
                         (busy_q[t] && !head[t]) ? wait_cnt_q[t] : 5'd0;
        head_cnt_q[t] <= (busy_q[t] && head[t] && !retire_i[t] && (head_cnt_q[t] != '1)) ?
                         head_cnt_q[t] + 2'd1 : 2'd0;
        for (int unsigned u = 0; u < N_TRK; u++) begin
          if (retire_i[u]) begin
            older_q[t][u] <= 1'b0;
            ahead_q[t][u] <= 1'b0;
          end
        end
      end

      // A request links behind every busy tracker of its line. A back-invalidation goes in front
      // of them all instead.
      if (alloc_valid_i) begin
        busy_q[alloc_trk_i]    <= 1'b1;
        line_q[alloc_trk_i]    <= alloc_line;
        decided_q[alloc_trk_i] <= alloc_bi;
        bi_q[alloc_trk_i]      <= alloc_bi;
        for (int unsigned u = 0; u < N_TRK; u++) begin
          older_q[alloc_trk_i][u] <= busy_q[u] && !retire_i[u];
          ahead_q[alloc_trk_i][u] <= !alloc_bi && same_line[u];
          if (alloc_bi && same_line[u]) begin
            ahead_q[u][alloc_trk_i] <= 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Environment: reset first, allocation of idle trackers only, retirement of decided heads only,
  // and one deciding pass a cycle, by a head that has not had one. A back-invalidation comes from
  // the deciding pass of a tracker of the other line, and the victim search lets it through only
  // if every busy tracker of its line, one that retires in this cycle included, is younger than
  // that pass and undecided. With SHN_FV_WAIT every head retires within HOLD cycles.
  always_comb begin
    if (first_q) begin
      m_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      m_alloc_idle : assume (!alloc_valid_i || !busy_q[alloc_trk_i]);
      m_retire_head : assume ((retire_i & ~(busy_q & head & decided_q)) == '0);
      m_decided_head : assume ((decided_i & ~(busy_q & head & ~decided_q)) == '0);
      m_one_decided : assume ((decided_i & (decided_i - N_TRK'(1))) == '0);
      if (alloc_bi) begin
        m_bi_source : assume (decided_i[bi_src_i] && line_q[bi_src_i] != alloc_line);
        for (int unsigned u = 0; u < N_TRK; u++) begin
          assume (!(busy_q[u] && line_q[u] == alloc_line) || (older_q[u][bi_src_i] && !decided_q[u]));
        end
      end
`ifdef SHN_FV_WAIT
      for (int unsigned t = 0; t < N_TRK; t++) begin
        assume (!(busy_q[t] && head[t] && head_cnt_q[t] >= 2'(HOLD)) || retire_i[t]);
      end
`endif
    end
  end
`endif

  // Properties
  logic one_head;
  logic in_order;
  logic has_head;
  logic decided_stays;
  logic bounded;

  always_comb begin
    one_head      = 1'b1;
    in_order      = 1'b1;
    has_head      = 1'b1;
    decided_stays = 1'b1;
    bounded       = 1'b1;
    for (int unsigned i = 0; i < N_TRK; i++) begin
      logic line_head;
      line_head = 1'b0;
      if (busy_q[i] && wait_cnt_q[i] > 5'(WAIT_BOUND)) begin
        bounded = 1'b0;
      end
      // A request that has had its deciding pass is never displaced
      if (busy_q[i] && decided_q[i] && !bi_q[i] && !head[i]) begin
        decided_stays = 1'b0;
      end
      for (int unsigned j = 0; j < N_TRK; j++) begin
        if (busy_q[i] && busy_q[j] && line_q[i] == line_q[j]) begin
          line_head |= head[j];
          if (i != j && head[i] && head[j]) begin
            one_head = 1'b0;
          end
          // The head of a line has no tracker ahead of it
          if (i != j && head[i] && ahead_q[i][j]) begin
            in_order = 1'b0;
          end
        end
      end
      if (busy_q[i] && !line_head) begin
        has_head = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_one_head_per_line : assert (one_head);
      a_chain_order : assert (in_order);
      a_line_has_head : assert (has_head);
      a_decided_not_displaced : assert (decided_stays);
`ifdef SHN_FV_WAIT
      a_bounded_wait : assert (bounded);
`endif
    end
  end
`else
  a_sva_one_head_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_head);
  a_sva_chain_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_order);
  a_sva_line_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) has_head);
  a_sva_decided_not_displaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decided_stays);
  a_sva_bounded_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bounded);
`endif

endmodule
