// Link watch: sees a link partner reset and reports the work the node had outstanding with it
//
// Each partner is one side, up while all of its outbound link-ups are high, and a fall of a side
// is taken as the partner's reset. The inbound link-ups of a side that is down are held low so
// that they start afresh. We count the mesh side in the cycle after the fall and the memory side
// once its receive buffers have drained, and each count that finds work makes one link-drop
// report.
module shn_link_watch
  import shn_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Outbound link-ups: rsp_out, snp_out, dat_out, mem_req, mem_dat_out
    input  logic          [      4:0]            lnkup_i,
    output logic                                 mesh_down_o,
    output logic                                 mem_down_o,
    // Mesh side
    input  logic          [N_TRK-1:0]            trk_free_i,
    input  logic                                 alloc_valid_i,
    input  logic          [TRK_W-1:0]            alloc_trk_i,
    input  shn_trk_kind_e                        alloc_kind_i,
    input  logic          [      2:0]            mesh_pend_i,
    input  logic          [      2:0]            mesh_owed_i,
    // Memory side
    input  logic                                 mem_rx_empty_i,
    input  logic          [N_TRK-1:0]            rd_waiting_i,
    input  logic          [N_TRK-1:0]            rd_open_i,
    input  logic          [N_TRK-1:0]            rd_dmt_i,
    input  logic          [N_TRK-1:0][MEM_W-1:0] rd_node_i,
    input  logic          [N_WBQ-1:0]            wr_open_i,
    input  logic          [N_WBQ-1:0][MEM_W-1:0] wr_node_i,
    input  logic                                 wdat_valid_i,
    input  logic          [WBQ_W-1:0]            wdat_entry_i,
    output logic                                 wdat_drop_o,
    output logic                                 wdat_hold_o,
    // Report
    input  logic                                 cfg_en_i,
    output logic                                 wake_o,
    output logic                                 err_valid_o,
    output shn_err_rec_t                         err_rec_o
);

  `include "shn_assert.svh"

  localparam int unsigned MESH = 0;
  localparam int unsigned MEM = 1;

  // Side link-ups
  logic [1:0] side_up;
  logic [1:0] side_up_q;
  logic [1:0] seen_q;
  logic [1:0] fall;

  assign side_up = {&lnkup_i[4:3], &lnkup_i[2:0]};
  assign fall = side_up_q & ~side_up;

  // The first rise after reset is no fall, and a side that has never been up is not down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_up_q <= '0;
      seen_q    <= '0;
    end else begin
      side_up_q <= side_up;
      seen_q    <= seen_q | side_up;
    end
  end

  assign mesh_down_o = seen_q[MESH] && !side_up[MESH];
  assign mem_down_o  = seen_q[MEM] && !side_up[MEM];

  // Flush trackers
  logic [N_TRK-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        flush_q[t] <= (flush_q[t] && !trk_free_i[t])
                   || (alloc_valid_i && (alloc_trk_i == TRK_W'(t)) && (alloc_kind_i == TRK_FLUSH)
                       && trk_free_i[t]);
      end
    end
  end

  // Mesh side, counted in the cycle after the fall. The owed flags are taken from the fall
  // cycle itself, because a fallen channel clears its own at the end of it.
  logic       mesh_fall_q;
  logic [2:0] mesh_low_q;
  logic       mesh_owed_q;
  logic       mesh_trk;
  logic       mesh_work;
  logic       mesh_rep_q;
  logic [7:0] mesh_info_q;
  logic       mesh_set;
  logic       mesh_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mesh_fall_q <= 1'b0;
      mesh_low_q  <= '0;
      mesh_owed_q <= 1'b0;
    end else begin
      mesh_fall_q <= fall[MESH];
      mesh_low_q  <= ~lnkup_i[2:0];
      mesh_owed_q <= (mesh_owed_i != '0);
    end
  end

  assign mesh_trk  = ((~trk_free_i & ~flush_q) != '0);
  assign mesh_work = mesh_trk || (mesh_pend_i != '0) || mesh_owed_q;
  assign mesh_set  = mesh_fall_q && mesh_work;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mesh_rep_q  <= 1'b0;
      mesh_info_q <= '0;
    end else begin
      if (mesh_take) begin
        mesh_rep_q <= 1'b0;
      end
      if (mesh_set) begin
        mesh_rep_q  <= 1'b1;
        mesh_info_q <= {mesh_trk, 4'b0000, mesh_low_q};
      end
    end
  end

  // DMT reads live from their pick until their tracker retires. A read leaves the waiting state
  // only by its pick, so the pick is seen a cycle late from registers, off the pick's own path.
  logic [N_TRK-1:0]            rd_waiting_q;
  logic [N_TRK-1:0]            dmt_pick;
  logic [N_TRK-1:0]            dmt_live_q;
  logic [N_TRK-1:0][MEM_W-1:0] dmt_node_q;

  assign dmt_pick = rd_waiting_q & ~rd_waiting_i & rd_dmt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_waiting_q <= '0;
      dmt_live_q   <= '0;
      dmt_node_q   <= '0;
    end else begin
      rd_waiting_q <= rd_waiting_i;
      dmt_live_q   <= (dmt_live_q | dmt_pick) & ~trk_free_i;
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (rd_waiting_i[t]) begin
          dmt_node_q[t] <= rd_node_i[t];
        end
      end
    end
  end

  // Memory side, counted once every flit that was in its receive buffers has been taken. What
  // was open in the cycle after the fall is kept, so that a request picked later is not counted.
  logic             mem_wait_q;
  logic [      1:0] mem_low_q;
  logic             mem_count;
  logic [N_TRK-1:0] dmt_open;
  logic [N_TRK-1:0] rd_kept_q;
  logic [N_TRK-1:0] dmt_kept_q;
  logic [N_WBQ-1:0] wr_kept_q;
  logic [N_TRK-1:0] rd_lost;
  logic [N_TRK-1:0] dmt_lost;
  logic [N_WBQ-1:0] wr_lost;
  logic             mem_read;
  logic             mem_write;
  logic [N_MEM-1:0] mem_nodes;
  logic             mem_rep_q;
  logic [      7:0] mem_info_q;
  logic [N_MEM-1:0] mem_nodes_q;
  logic             mem_set;
  logic             mem_take;
  logic             mem_fall_q;

  assign dmt_open  = (dmt_live_q | dmt_pick) & ~trk_free_i;
  assign rd_lost   = rd_open_i & (mem_fall_q ? '1 : rd_kept_q);
  assign dmt_lost  = dmt_open & (mem_fall_q ? '1 : dmt_kept_q);
  assign wr_lost   = wr_open_i & (mem_fall_q ? '1 : wr_kept_q);
  assign mem_count = mem_wait_q && mem_rx_empty_i;
  assign mem_read  = (rd_lost != '0) || (dmt_lost != '0);
  assign mem_write = (wr_lost != '0);
  assign mem_set   = mem_count && (mem_read || mem_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_kept_q  <= '0;
      dmt_kept_q <= '0;
      wr_kept_q  <= '0;
    end else if (mem_wait_q) begin
      rd_kept_q  <= rd_lost;
      dmt_kept_q <= dmt_lost;
      wr_kept_q  <= wr_lost;
    end
  end

  always_comb begin
    mem_nodes = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (rd_lost[t]) begin
        mem_nodes[rd_node_i[t]] = 1'b1;
      end
      if (dmt_lost[t]) begin
        mem_nodes[dmt_node_q[t]] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < N_WBQ; e++) begin
      if (wr_lost[e]) begin
        mem_nodes[wr_node_i[e]] = 1'b1;
      end
    end
  end

  // A fall that comes again before the count joins it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_wait_q  <= 1'b0;
      mem_low_q   <= '0;
      mem_rep_q   <= 1'b0;
      mem_info_q  <= '0;
      mem_nodes_q <= '0;
    end else begin
      if (fall[MEM]) begin
        mem_wait_q <= 1'b1;
        mem_low_q  <= (mem_wait_q ? mem_low_q : 2'b00) | ~lnkup_i[4:3];
      end else if (mem_count) begin
        mem_wait_q <= 1'b0;
      end
      if (mem_take) begin
        mem_rep_q <= 1'b0;
      end
      if (mem_set) begin
        mem_rep_q   <= 1'b1;
        mem_info_q  <= {1'b0, mem_write, mem_read, mem_low_q, 3'b000};
        mem_nodes_q <= mem_nodes;
      end
    end
  end

  // Write beats of the writes open at the fall are dropped, and in the cycle after the fall, while
  // they are being marked, no beat leaves
  logic [N_WBQ-1:0] lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_fall_q <= 1'b0;
      lost_q     <= '0;
    end else begin
      mem_fall_q <= fall[MEM];
      lost_q     <= (lost_q | (mem_fall_q ? wr_open_i : '0)) & wr_open_i;
    end
  end

  assign wdat_hold_o = mem_fall_q;
  assign wdat_drop_o = wdat_valid_i && lost_q[wdat_entry_i] && !mem_fall_q;

  // Reports, one a cycle, the memory side's first
  assign mem_take    = mem_rep_q && cfg_en_i;
  assign mesh_take   = mesh_rep_q && cfg_en_i && !mem_rep_q;
  assign err_valid_o = (mem_rep_q || mesh_rep_q) && cfg_en_i;

  always_comb begin
    err_rec_o = '0;
    if (mem_rep_q) begin
      err_rec_o.addr = PA_W'(mem_nodes_q);
      err_rec_o.info = mem_info_q;
    end else begin
      err_rec_o.info = mesh_info_q;
    end
  end

  assign wake_o = mesh_fall_q || mesh_rep_q || mem_wait_q || mem_rep_q;

  // A waiting report is taken before the next one of its side
  `SHN_ASSERT_NEVER(a_link_mesh_report_lost, mesh_set && mesh_rep_q && !mesh_take, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_link_mem_report_lost, mem_set && mem_rep_q && !mem_take, clk_i, rst_ni)

  // Every report names a channel, and only its own side's flags
  `SHN_ASSERT(a_link_report_named, err_valid_o |-> err_rec_o.info[4:0] != '0, clk_i, rst_ni)
  `SHN_ASSERT(a_link_report_side,
              err_valid_o |-> (err_rec_o.info[2:0] == '0) || (err_rec_o.info[6:3] == '0), clk_i,
              rst_ni)

  // Only beats of writes that were open at a fall are dropped
  `SHN_ASSERT(a_link_drop_open, wdat_drop_o |-> wr_open_i[wdat_entry_i], clk_i, rst_ni)

  `SHN_COVER(c_link_mesh_report, mesh_set, clk_i, rst_ni)
  `SHN_COVER(c_link_mem_report, mem_set, clk_i, rst_ni)
  `SHN_COVER(c_link_mem_waits, mem_wait_q && !mem_rx_empty_i, clk_i, rst_ni)
  `SHN_COVER(c_link_beat_dropped, wdat_drop_o, clk_i, rst_ni)
  `SHN_COVER(c_link_both_reports, mem_rep_q && mesh_rep_q, clk_i, rst_ni)
  `SHN_COVER(c_link_fall_idle, fall != '0 && !mesh_set && !mem_wait_q, clk_i, rst_ni)

endmodule
