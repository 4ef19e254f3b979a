// Write-back queue: sixteen entries, each holding one dirty line bound for
// memory. The pipeline allocates an entry at the deciding pass, before the
// data has left the data array, so every later pass finds the line here and
// waits. A write command readies the entry, or drops it when the data turned
// out not to need memory, and the entry retires after memory's Comp (at once
// for a drop), freeing its line buffer.
module shn_wbq
  import shn_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Allocation from the pipeline
    input  logic                                      alloc_valid_i,
    input  shn_wbq_alloc_t                            alloc_i,
    input  logic           [N_WAYGRP-1:0]             alloc_grp_i,
    output logic           [   WBQ_W-1:0]             alloc_idx_o,
    output logic                                      full_o,
    output logic                                      nearly_full_o,
    output logic                                      empty_o,
    // Search by every pass
    input  logic           [  LINE_W-1:0]             search_line_i,
    output logic                                      search_hit_o,
    // Write command
    input  logic                                      write_valid_i,
    input  logic           [   WBQ_W-1:0]             write_idx_i,
    input  logic           [    LB_W-1:0]             write_lb_i,
    input  logic           [   QOS_W-1:0]             write_qos_i,
    input  logic                                      write_ptl_i,
    input  logic                                      write_notify_i,
    input  logic           [   TRK_W-1:0]             write_trk_i,
    input  logic                                      write_mapped_i,
    input  logic                                      write_drop_i,
    input  logic           [   MEM_W-1:0]             write_node_i,
    output logic                                      write_ok_o,
    // Entries waiting to send their request
    output logic           [   N_WBQ-1:0]             send_req_o,
    output logic           [   N_WBQ-1:0][ MEM_W-1:0] node_o,
    output logic           [   N_WBQ-1:0][PART_W-1:0] part_o,
    output logic           [   N_WBQ-1:0][ QOS_W-1:0] qos_o,
    output logic           [   N_WBQ-1:0][LINE_W-1:0] line_o,
    output logic           [   N_WBQ-1:0][  LB_W-1:0] lb_o,
    output logic           [   N_WBQ-1:0]             ptl_o,
    input  logic           [   N_WBQ-1:0]             sent_i,
    output logic           [   N_WBQ-1:0]             open_o,
    // Both data beats handed to the link
    input  logic                                      data_done_valid_i,
    input  logic           [   WBQ_W-1:0]             data_done_idx_i,
    // Comp from memory
    input  logic                                      comp_valid_i,
    input  logic           [   WBQ_W-1:0]             comp_idx_i,
    input  shn_resp_err_e                             comp_err_i,
    output logic                                      comp_ok_o,
    // Entry retired, its line buffer freed
    output logic                                      release_o,
    output logic           [    LB_W-1:0]             release_lb_o,
    output logic                                      release_notify_o,
    output logic           [   TRK_W-1:0]             release_trk_o,
    output shn_resp_err_e                             release_err_o,
    output logic           [N_WAYGRP-1:0]             grp_pending_o
);

  `include "shn_assert.svh"

  typedef enum logic [2:0] {
    WB_FREE,
    WB_HELD,
    WB_READY,
    WB_SENT,
    WB_WAIT_COMP,
    WB_RELEASE
  } wb_state_e;

  wb_state_e [N_WBQ-1:0] state_q;
  logic [N_WBQ-1:0] comp_seen_q;
  logic [N_WBQ-1:0] mapped_q;
  logic [N_WBQ-1:0][LINE_W-1:0] line_q;
  logic [N_WBQ-1:0][LB_W-1:0] lb_q;
  logic [N_WBQ-1:0][PART_W-1:0] part_q;
  logic [N_WBQ-1:0][MEM_W-1:0] node_q;
  logic [N_WBQ-1:0][QOS_W-1:0] qos_q;
  logic [N_WBQ-1:0] ptl_q;
  logic [N_WBQ-1:0] notify_q;
  logic [N_WBQ-1:0][TRK_W-1:0] trk_q;
  shn_resp_err_e [N_WBQ-1:0] err_q;

  // Free entry, search and status
  logic [N_WBQ-1:0] free;
  logic [N_WBQ-1:0] retiring;
  logic [WBQ_W-1:0] release_idx;
  logic [N_WBQ-1:0] held;

  // An allocation in this cycle already counts, so a pass one cycle behind its
  // allocating pass still sees the line
  always_comb begin
    alloc_idx_o  = '0;
    release_idx  = '0;
    search_hit_o = alloc_valid_i && (alloc_i.line == search_line_i);
    for (int e = N_WBQ - 1; e >= 0; e--) begin
      free[e] = (state_q[e] == WB_FREE);
      retiring[e] = (state_q[e] == WB_RELEASE);
      held[e] = (state_q[e] == WB_HELD);
      send_req_o[e] = (state_q[e] == WB_READY);
      open_o[e] = (state_q[e] == WB_SENT) || (state_q[e] == WB_WAIT_COMP);
      if (free[e]) begin
        alloc_idx_o = WBQ_W'(e);
      end
      if (retiring[e]) begin
        release_idx = WBQ_W'(e);
      end
      if (!free[e] && (line_q[e] == search_line_i)) begin
        search_hit_o = 1'b1;
      end
    end
  end

  assign full_o = (free == '0);
  assign nearly_full_o = $onehot0(free);
  assign empty_o = (free == '1);

  assign node_o = node_q;
  assign part_o = part_q;
  assign qos_o = qos_q;
  assign line_o = line_q;
  assign lb_o = lb_q;
  assign ptl_o = ptl_q;

  assign write_ok_o = (state_q[write_idx_i] == WB_HELD);

  // A Comp is expected once the request has gone
  assign comp_ok_o = ((state_q[comp_idx_i] == WB_SENT) || (state_q[comp_idx_i] == WB_WAIT_COMP))
                   && !comp_seen_q[comp_idx_i];

  assign release_o = (retiring != '0);
  assign release_lb_o = lb_q[release_idx];
  assign release_notify_o = release_o && notify_q[release_idx];
  assign release_trk_o = trk_q[release_idx];
  assign release_err_o = mapped_q[release_idx] ? err_q[release_idx] : ERR_NDERR;

  // Entry states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {N_WBQ{WB_FREE}};
      comp_seen_q <= '0;
    end else begin
      if (release_o) begin
        state_q[release_idx] <= WB_FREE;
      end

      if (alloc_valid_i) begin
        state_q[alloc_idx_o] <= WB_HELD;
        comp_seen_q[alloc_idx_o] <= 1'b0;
      end

      // A dropped entry, or an unmapped line that has nowhere to go, retires at once
      if (write_valid_i && write_ok_o) begin
        state_q[write_idx_i] <= (write_mapped_i && !write_drop_i) ? WB_READY : WB_RELEASE;
      end

      // The request's grant comes one-hot from the pick, which is late in its cycle
      for (int unsigned e = 0; e < N_WBQ; e++) begin
        if (sent_i[e]) begin
          state_q[e] <= WB_SENT;
        end
      end

      // A Comp that overtakes the data waits for the last beat
      if (comp_valid_i && comp_ok_o) begin
        if (state_q[comp_idx_i] == WB_WAIT_COMP) begin
          state_q[comp_idx_i] <= WB_RELEASE;
        end else begin
          comp_seen_q[comp_idx_i] <= 1'b1;
        end
      end

      if (data_done_valid_i) begin
        comp_seen_q[data_done_idx_i] <= 1'b0;
        if (comp_seen_q[data_done_idx_i]
            || (comp_valid_i && comp_ok_o && (comp_idx_i == data_done_idx_i))) begin
          state_q[data_done_idx_i] <= WB_RELEASE;
        end else begin
          state_q[data_done_idx_i] <= WB_WAIT_COMP;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      line_q[alloc_idx_o] <= alloc_i.line;
      part_q[alloc_idx_o] <= alloc_i.part_id;
      lb_q[alloc_idx_o]   <= alloc_i.lb;
    end
    // The line is mapped only when its write is commanded, off the allocation's path. A drop
    // sends nothing, so it retires without the unmapped error even for an unmapped line.
    if (write_valid_i && write_ok_o) begin
      node_q[write_idx_i] <= write_node_i;
      mapped_q[write_idx_i] <= write_mapped_i || write_drop_i;
      lb_q[write_idx_i] <= write_lb_i;
      qos_q[write_idx_i] <= write_qos_i;
      ptl_q[write_idx_i] <= write_ptl_i;
      trk_q[write_idx_i] <= write_trk_i;
      err_q[write_idx_i] <= ERR_OK;
    end
    if (comp_valid_i && comp_ok_o) begin
      err_q[comp_idx_i] <= comp_err_i;
    end
  end

  // The notify flag is control state, so it is reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notify_q <= '0;
    end else if (write_valid_i && write_ok_o) begin
      notify_q[write_idx_i] <= write_notify_i;
    end
  end

  // Way group of each entry's data until its write is commanded. Once commanded the data is in a
  // line buffer, so a held entry is the only one that can keep a group from going OFF.
  logic [N_WBQ-1:0][N_WAYGRP-1:0] grp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_q <= '0;
    end else if (alloc_valid_i) begin
      grp_q[alloc_idx_o] <= alloc_grp_i;
    end
  end

  always_comb begin
    grp_pending_o = '0;
    for (int unsigned e = 0; e < N_WBQ; e++) begin
      if (held[e]) begin
        grp_pending_o = grp_pending_o | grp_q[e];
      end
    end
  end

  // Handshake and state invariants
  `SHN_ASSERT_NEVER(a_wbq_alloc_full, alloc_valid_i && full_o, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_wbq_write_not_held, write_valid_i && !write_ok_o, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_alloc_grp_onehot, alloc_valid_i |-> $onehot0(alloc_grp_i), clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_sent_onehot, $onehot0(sent_i), clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_sent_ready, (sent_i & ~send_req_o) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_data_sent, data_done_valid_i |-> state_q[data_done_idx_i] == WB_SENT, clk_i,
              rst_ni)
  for (genvar e = 0; e < N_WBQ; e++) begin : g_inv
    `SHN_ASSERT(a_wbq_comp_seen_sent, comp_seen_q[e] |-> state_q[e] == WB_SENT, clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // At most one entry per line, so that memory takes two writes of a line in the order decided
  logic line_queued;

  always_comb begin
    line_queued = 1'b0;
    for (int unsigned e = 0; e < N_WBQ; e++) begin
      if (!free[e] && (line_q[e] == alloc_i.line)) begin
        line_queued = 1'b1;
      end
    end
  end

  `SHN_ASSERT_NEVER(a_wbq_line_once, alloc_valid_i && line_queued, clk_i, rst_ni)
`endif

  // Cases the tests must reach
  `SHN_COVER(c_wbq_full, full_o, clk_i, rst_ni)
  `SHN_COVER(c_wbq_comp_early, comp_valid_i && comp_ok_o && (state_q[comp_idx_i] == WB_SENT),
             clk_i, rst_ni)
  `SHN_COVER(c_wbq_unmapped, write_valid_i && write_ok_o && !write_mapped_i, clk_i, rst_ni)
  `SHN_COVER(c_wbq_drop, write_valid_i && write_ok_o && write_drop_i, clk_i, rst_ni)

endmodule
