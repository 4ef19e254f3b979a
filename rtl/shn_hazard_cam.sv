// Address hazard CAM of the POC queue. Trackers of one line form a chain in arrival
// order: a new tracker links behind the tail of its line and sleeps until that tracker
// retires, so only the head of each chain acts. A back-invalidation goes to the front of
// its line's chain instead, and the head it displaces sleeps until it retires. A second
// port searches victim lines chosen by the pipeline against the busy trackers, skipping
// younger trackers that have not yet had their deciding pass.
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
    // The tracker allocated now heads its line from the next cycle
    output logic                          alloc_head_o,
    // Victim search
    input  logic [       1:0]             vcam_valid_i,
    input  logic [       1:0][LINE_W-1:0] vcam_line_i,
    // Port 0 searches for a pass, not for the flush walk
    input  logic                          vcam_pass_i,
    // Tracker of the pass whose search comes in the next cycle
    input  logic [ TRK_W-1:0]             vcam_next_trk_i,
    output logic [       1:0]             vcam_hit_o,
    // The tracker named by vcam_next_trk_i in the cycle before sleeps now
    output logic                          pass_demoted_o,
    // Arrival order and deciding passes
    input  logic [ N_TRK-1:0][ N_TRK-1:0] older_i,
    input  logic                          alloc_decided_i,
    input  logic [ N_TRK-1:0]             decided_i
);

  `include "shn_assert.svh"

  logic [N_TRK-1:0]            tail_q;
  logic [N_TRK-1:0]            wait_q;
  logic [N_TRK-1:0][TRK_W-1:0] pred_q;
  logic [N_TRK-1:0]            line_match;
  logic [N_TRK-1:0]            tail_match;
  logic [N_TRK-1:0]            head_match;
  logic                        link;
  logic [TRK_W-1:0]            link_trk;
  logic                        front;
  logic                        demote;
  logic [TRK_W-1:0]            demote_trk;
  logic [N_TRK-1:0]            decided_q;

  // The tail of the line, unless it leaves in this cycle, and its head
  always_comb begin
    link_trk   = '0;
    demote_trk = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      line_match[t] = busy_i[t] && line_i[t] == alloc_line_i;
      tail_match[t] = line_match[t] && !retire_i[t] && tail_q[t];
      head_match[t] = line_match[t] && !wait_q[t];
      if (tail_match[t]) begin
        link_trk = TRK_W'(t);
      end
      if (head_match[t]) begin
        demote_trk = TRK_W'(t);
      end
    end
  end

  // A tracker that is decided from allocation (a back-invalidation) goes in front of its line.
  // The victim search lets one through only if the line's trackers are all younger than the
  // deciding pass and undecided, so the head it displaces has not acted yet. Should the head be
  // decided all the same, the new tracker links behind the tail as any other.
  assign front = alloc_valid_i && alloc_decided_i && ((head_match & decided_q) == '0);
  assign link = alloc_valid_i && !front && (tail_match != '0);
  assign demote = front && (head_match != '0);
  assign alloc_head_o = front || (tail_match == '0);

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
      if (demote) begin
        wait_q[demote_trk] <= 1'b1;
        pred_q[demote_trk] <= alloc_trk_i;
      end
      if (alloc_valid_i) begin
        tail_q[alloc_trk_i] <= !front || (tail_match == '0);
        wait_q[alloc_trk_i] <= link;
        pred_q[alloc_trk_i] <= link_trk;
      end
    end
  end

  assign head_o = busy_i & ~wait_q;

  // Trackers past their deciding pass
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
  // A younger tracker without its deciding pass blocks neither victim of a pass. Matching it let
  // a stream of younger requests for the victim line starve the older miss. For an SLC victim the
  // interlock holds that tracker's pass until the evicting pass has written the set, so the pass
  // simply misses. For an SF victim the back-invalidation goes in front of the line's chain, and
  // a pass of the displaced head that is already on its way is replayed by the pipeline. The
  // flush walk's search matches every tracker.
  //
  // The age row of the searching pass is taken one cycle ahead, which keeps its 64-way select off
  // the search. A tracker allocated in the cycle the row is taken is younger than the pass, so we
  // clear its bit there rather than keep the old owner's. A completing pass does not replay, and
  // the stale bit would make it allocate nothing. Decided bits are read live, so a
  // back-invalidation allocated in between is still seen.
  logic [N_TRK-1:0] older_row_q;
  logic [N_TRK-1:0] blocker;
  logic             demoted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_row_q <= '0;
      demoted_q   <= 1'b0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        older_row_q[t] <= older_i[t][vcam_next_trk_i] && !(alloc_valid_i && (alloc_trk_i == TRK_W'(t)));
      end
      demoted_q <= wait_q[vcam_next_trk_i];
    end
  end

  assign pass_demoted_o = demoted_q;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      blocker[t] = busy_i[t] && (!vcam_pass_i || decided_q[t] || older_row_q[t]);
    end
  end

  always_comb begin
    vcam_hit_o = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (vcam_valid_i[0] && blocker[t] && line_i[t] == vcam_line_i[0]) begin
        vcam_hit_o[0] = 1'b1;
      end
      if (vcam_valid_i[1] && blocker[t] && line_i[t] == vcam_line_i[1]) begin
        vcam_hit_o[1] = 1'b1;
      end
    end
  end

  // Checks
  `SHN_ASSERT(a_cam_alloc_idle, alloc_valid_i |-> !busy_i[alloc_trk_i], clk_i, rst_ni)
  `SHN_ASSERT(a_cam_one_tail, $onehot0(tail_match), clk_i, rst_ni)
  `SHN_ASSERT(a_cam_retire_head, (retire_i & ~head_o) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_cam_alloc_head, alloc_valid_i && alloc_head_o |=> head_o[$past(alloc_trk_i)],
              clk_i, rst_ni)
  `SHN_ASSERT(a_cam_decided_busy, (decided_i & ~busy_i) == '0, clk_i, rst_ni)
  // The placement in front relies on this: a head that retires has decided, so a back-invalidation
  // allocated in the same cycle never displaces it
  `SHN_ASSERT(a_cam_retire_decided, (retire_i & ~(decided_q | decided_i)) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_cam_one_head_match, $onehot0(head_match), clk_i, rst_ni)
  `SHN_ASSERT(a_cam_demote_undecided, demote |-> !decided_q[demote_trk], clk_i, rst_ni)
  `SHN_ASSERT(a_cam_front_heads, alloc_valid_i && front |=> head_o[$past(alloc_trk_i)], clk_i,
              rst_ni)

  // What the queue must give the chain logic
  `SHN_ASSERT(a_cam_one_decided, $onehot0(decided_i), clk_i, rst_ni)
  // A decided tracker of the line sends the allocation into the fallback link, which the proof
  // leaves out. One that decides in this cycle is not in decided_q yet and would be displaced.
  `SHN_ASSERT(a_cam_front_undecided,
              alloc_valid_i && alloc_decided_i |-> (line_match & (decided_q | decided_i)) == '0,
              clk_i, rst_ni)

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
