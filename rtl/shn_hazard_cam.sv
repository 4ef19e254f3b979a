// Address hazard CAM of the POC queue. Trackers of one line form a chain in arrival
// order: a new tracker links behind the tail of its line and sleeps until that tracker
// retires, so only the head of each chain acts. A second port searches victim lines
// chosen by the pipeline against the busy trackers, and for an SLC victim of a pass it
// skips younger trackers that have not yet had their deciding pass.
module shn_hazard_cam
  import shn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          alloc_valid_i,
    input  logic [ TRK_W-1:0]             alloc_trk_i,
    input  logic [LINE_W-1:0]             alloc_line_i,
    input  logic [ N_TRK-1:0]             busy_i,
    input  logic [ N_TRK-1:0]             retire_i,
    input  logic [ N_TRK-1:0][LINE_W-1:0] line_i,
    output logic [ N_TRK-1:0]             head_o,
    // Victim search
    input  logic [       1:0]             vcam_valid_i,
    input  logic [       1:0][LINE_W-1:0] vcam_line_i,
    // Port 0 searches for a pass, not for the flush walk
    input  logic                          vcam_pass_i,
    // Tracker of the pass whose search comes in the next cycle
    input  logic [ TRK_W-1:0]             vcam_next_trk_i,
    output logic [       1:0]             vcam_hit_o,
    // Arrival order and deciding passes
    input  logic [ N_TRK-1:0][ N_TRK-1:0] older_i,
    input  logic                          alloc_decided_i,
    input  logic [ N_TRK-1:0]             decided_i
);

  `include "shn_assert.svh"

  logic [N_TRK-1:0]            tail_q;
  logic [N_TRK-1:0]            wait_q;
  logic [N_TRK-1:0][TRK_W-1:0] pred_q;
  logic [N_TRK-1:0]            tail_match;
  logic                        link;
  logic [TRK_W-1:0]            link_trk;

  // The tail of the line, unless it leaves in this cycle
  always_comb begin
    link_trk = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      tail_match[t] = busy_i[t] && !retire_i[t] && tail_q[t] && line_i[t] == alloc_line_i;
      if (tail_match[t]) begin
        link_trk = TRK_W'(t);
      end
    end
  end

  assign link = alloc_valid_i && (tail_match != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      wait_q <= '0;
      pred_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (wait_q[t] && retire_i[pred_q[t]]) begin
          wait_q[t] <= 1'b0;
        end
        if (retire_i[t]) begin
          tail_q[t] <= 1'b0;
        end
      end
      if (link) begin
        tail_q[link_trk] <= 1'b0;
      end
      if (alloc_valid_i) begin
        tail_q[alloc_trk_i] <= 1'b1;
        wait_q[alloc_trk_i] <= link;
        pred_q[alloc_trk_i] <= link_trk;
      end
    end
  end

  assign head_o = busy_i & ~wait_q;

  // Trackers past their deciding pass
  logic [N_TRK-1:0] decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
    end else begin
      decided_q <= decided_q | decided_i;
      if (alloc_valid_i) begin
        decided_q[alloc_trk_i] <= alloc_decided_i;
      end
    end
  end

  // Only busy trackers are searched, so the result has no path from this cycle's allocation.
  // The pipeline searches in the cycle of its back-invalidation request, which wins that
  // cycle's allocation, so no new tracker of the victim line is missed.
  //
  // A younger tracker without its deciding pass does not block an SLC victim (port 0). The
  // interlock holds its pass until the evicting pass has written the set, so that pass simply
  // misses. Matching it let a stream of younger requests for the victim line starve the older miss.
  //
  // The SF victim (port 1) still matches every tracker. Its back-invalidation would link behind
  // the younger tracker, whose pass would then find no SF entry while clusters still hold the line.
  //
  // The age row of the searching pass is taken one cycle ahead, which keeps its 64-way select off
  // the search. A tracker that retires and is allocated again in between may keep the old row's
  // bit, which only costs a replay. Decided bits are read live, so a back-invalidation allocated
  // in between is still seen.
  logic [N_TRK-1:0] older_row_q;
  logic [N_TRK-1:0] slc_blocker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_row_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        older_row_q[t] <= older_i[t][vcam_next_trk_i];
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      slc_blocker[t] = busy_i[t] && (!vcam_pass_i || decided_q[t] || older_row_q[t]);
    end
  end

  always_comb begin
    vcam_hit_o = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (vcam_valid_i[0] && slc_blocker[t] && line_i[t] == vcam_line_i[0]) begin
        vcam_hit_o[0] = 1'b1;
      end
      if (vcam_valid_i[1] && busy_i[t] && line_i[t] == vcam_line_i[1]) begin
        vcam_hit_o[1] = 1'b1;
      end
    end
  end

  // Checks
  `SHN_ASSERT(a_cam_alloc_idle, alloc_valid_i |-> !busy_i[alloc_trk_i], clk_i, rst_ni)
  `SHN_ASSERT(a_cam_one_tail, $onehot0(tail_match), clk_i, rst_ni)
  `SHN_ASSERT(a_cam_retire_head, (retire_i & ~head_o) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_cam_decided_busy, (decided_i & ~busy_i) == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [N_TRK-1:0] head_clash;
  logic [N_TRK-1:0] tail_clash;

  always_comb begin
    for (int unsigned i = 0; i < N_TRK; i++) begin
      head_clash[i] = 1'b0;
      tail_clash[i] = 1'b0;
      for (int unsigned j = i + 1; j < N_TRK; j++) begin
        if (busy_i[i] && busy_i[j] && line_i[i] == line_i[j]) begin
          head_clash[i] |= head_o[i] && head_o[j];
          tail_clash[i] |= tail_q[i] && tail_q[j];
        end
      end
    end
  end

  `SHN_ASSERT(a_cam_one_head_per_line, head_clash == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_cam_one_tail_per_line, tail_clash == '0, clk_i, rst_ni)
`endif

endmodule
