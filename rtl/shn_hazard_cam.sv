// Address hazard CAM of the POC queue. Trackers of one line form a chain in arrival
// order: a new tracker links behind the tail of its line and sleeps until that tracker
// retires, so only the head of each chain acts. A second port searches victim lines
// chosen by the pipeline against every busy tracker.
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
    output logic [       1:0]             vcam_hit_o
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

  // Only busy trackers are searched, so the result has no path from this cycle's allocation.
  // The pipeline searches in the cycle of its back-invalidation request, which wins that
  // cycle's allocation, so no new tracker of the victim line is missed.
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      vcam_hit_o[p] = 1'b0;
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (vcam_valid_i[p] && busy_i[t] && line_i[t] == vcam_line_i[p]) begin
          vcam_hit_o[p] = 1'b1;
        end
      end
    end
  end

  // Checks
  `SHN_ASSERT(a_cam_alloc_idle, alloc_valid_i |-> !busy_i[alloc_trk_i], clk_i, rst_ni)
  `SHN_ASSERT(a_cam_one_tail, $onehot0(tail_match), clk_i, rst_ni)
  `SHN_ASSERT(a_cam_retire_head, (retire_i & ~head_o) == '0, clk_i, rst_ni)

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
