// Hazard CAM at four trackers: one head per line, arrival order and a bounded wait
module shn_hazard_fv
  import shn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             alloc_valid_i,
    input logic [TRK_W-1:0] alloc_trk_i,
    input logic [      1:0] alloc_line_sel_i,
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
  // Trackers of a line that were allocated before tracker t and are still busy
  logic [ N_TRK-1:0][ N_TRK-1:0] older_q;
  logic [ N_TRK-1:0]             head;
  logic [       1:0]             vcam_hit;
  logic [LINE_W-1:0]             alloc_line;

  // Two distinct line addresses are enough for every collision
  assign alloc_line = LINE_W'(alloc_line_sel_i[0]);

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
      .vcam_valid_i   (2'b00),
      .vcam_line_i    ('0),
      .vcam_pass_i    (1'b0),
      .vcam_next_trk_i('0),
      .vcam_hit_o     (vcam_hit),
      .older_i        ('0),
      .alloc_decided_i(1'b0),
      .decided_i      ('0)
  );

  // Tracker pool around the CAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      line_q     <= '0;
      wait_cnt_q <= '0;
      head_cnt_q <= '0;
      older_q    <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (retire_i[t]) begin
          busy_q[t] <= 1'b0;
        end
        wait_cnt_q[t] <= (busy_q[t] && !head[t] && (wait_cnt_q[t] != '1)) ? wait_cnt_q[t] + 5'd1 :
                         (busy_q[t] && !head[t]) ? wait_cnt_q[t] : 5'd0;
        head_cnt_q[t] <= (busy_q[t] && head[t] && !retire_i[t] && (head_cnt_q[t] != '1)) ?
                         head_cnt_q[t] + 2'd1 : 2'd0;
        for (int unsigned u = 0; u < N_TRK; u++) begin
          if (retire_i[u]) begin
            older_q[t][u] <= 1'b0;
          end
        end
      end
      if (alloc_valid_i) begin
        busy_q[alloc_trk_i] <= 1'b1;
        line_q[alloc_trk_i] <= alloc_line;
        for (int unsigned u = 0; u < N_TRK; u++) begin
          older_q[alloc_trk_i][u] <= busy_q[u] && !retire_i[u] && (line_q[u] == alloc_line);
        end
      end
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Environment: reset first, allocation of idle trackers only, retirement of heads only,
  // and every head retires within HOLD cycles
  always_comb begin
    if (first_q) begin
      m_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      m_alloc_idle : assume (!alloc_valid_i || !busy_q[alloc_trk_i]);
      m_retire_head : assume ((retire_i & ~(busy_q & head)) == '0);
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
  logic bounded;

  always_comb begin
    one_head = 1'b1;
    in_order = 1'b1;
    bounded  = 1'b1;
    for (int unsigned i = 0; i < N_TRK; i++) begin
      if (busy_q[i] && wait_cnt_q[i] > 5'(WAIT_BOUND)) begin
        bounded = 1'b0;
      end
      for (int unsigned j = 0; j < N_TRK; j++) begin
        if (i != j && busy_q[i] && busy_q[j] && line_q[i] == line_q[j]) begin
          if (head[i] && head[j]) begin
            one_head = 1'b0;
          end
          // The head of a line is its oldest tracker
          if (head[i] && older_q[i][j]) begin
            in_order = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_one_head_per_line : assert (one_head);
      a_arrival_order : assert (in_order);
`ifdef SHN_FV_WAIT
      a_bounded_wait : assert (bounded);
`endif
    end
  end
`else
  a_sva_one_head_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_head);
  a_sva_arrival_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_order);
  a_sva_bounded_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bounded);
`endif

endmodule
