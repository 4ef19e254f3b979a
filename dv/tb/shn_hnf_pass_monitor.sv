// Tracker events of the POC queue, flush passes and way-group openings for the cocotb scoreboard
module shn_hnf_pass_monitor
  import shn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           alloc_valid_i,
    input  logic           [    TRK_W-1:0] alloc_trk_i,
    input  shn_trk_alloc_t                 alloc_i,
    input  logic                           res_ok_i,
    input  logic           [    TRK_W-1:0] res_trk_i,
    input  shn_pass_kind_e                 res_kind_i,
    input  shn_replay_e                    res_replay_i,
    input  logic           [    N_TRK-1:0] decided_i,
    input  logic           [    N_TRK-1:0] retire_i,
    input  logic                           flush_p3_i,
    input  logic           [SLC_SET_W-1:0] flush_set_i,
    input  logic           [          1:0] flush_grp_i,
    input  logic                           flush_clean_i,
    input  logic           [    WAY_W-1:0] flush_clean_way_i,
    input  logic                           flush_dirty_i,
    input  logic           [    WAY_W-1:0] flush_dirty_way_i,
    input  logic                           flush_offer_i,
    input  logic                           flush_ready_i,
    input  logic           [          1:0] flush_offer_grp_i,
    input  logic           [ N_WAYGRP-1:0] off_req_i,
    input  logic           [ N_WAYGRP-1:0] grp_closed_i,
    input  logic           [ N_WAYGRP-1:0] grp_off_i,
    output logic                           alloc_valid_o,
    output logic           [    TRK_W-1:0] alloc_trk_o,
    output logic           [          1:0] alloc_kind_o,
    output logic           [    NID_W-1:0] alloc_src_o,
    output logic           [    TXN_W-1:0] alloc_txn_id_o,
    output logic           [     PA_W-1:0] alloc_addr_o,
    output logic                           pass_valid_o,
    output logic           [    TRK_W-1:0] pass_trk_o,
    output logic           [          1:0] pass_kind_o,
    output logic           [    N_TRK-1:0] retire_o,
    output logic                           flush_valid_o,
    output logic           [SLC_SET_W-1:0] flush_set_o,
    output logic           [          1:0] flush_grp_o,
    output logic                           flush_clean_valid_o,
    output logic           [    WAY_W-1:0] flush_clean_way_o,
    output logic                           flush_dirty_valid_o,
    output logic           [    WAY_W-1:0] flush_dirty_way_o,
    output logic           [ N_WAYGRP-1:0] grp_close_o,
    output logic           [ N_WAYGRP-1:0] grp_close_due_o,
    output logic           [ N_WAYGRP-1:0] grp_open_o,
    output logic           [ N_WAYGRP-1:0] grp_open_due_o
);

  logic taken;

  // Allocation
  assign alloc_valid_o  = alloc_valid_i;
  assign alloc_trk_o    = alloc_trk_i;
  assign alloc_kind_o   = alloc_i.kind;
  assign alloc_src_o    = alloc_i.req.src_id;
  assign alloc_txn_id_o = alloc_i.req.txn_id;
  assign alloc_addr_o   = alloc_i.req.addr;

  // Pass result taken without replay
  assign taken          = res_ok_i && (res_replay_i == RPL_NONE);
  assign pass_valid_o   = taken;
  assign pass_trk_o     = res_trk_i;
  assign pass_kind_o    = res_kind_i;

  // Retirement
  assign retire_o       = retire_i;

  // Flush pass taken
  //
  // A flush pass writes its tag row in P3, while a tracker's result is taken a cycle later, in P4.
  // We hold the flush pass for that cycle so that both kinds come out in pipeline order, at most
  // one a cycle. A flush pass that drops no clean way and hands no dirty way changed nothing and
  // is not reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_o       <= 1'b0;
      flush_set_o         <= '0;
      flush_grp_o         <= '0;
      flush_clean_valid_o <= 1'b0;
      flush_clean_way_o   <= '0;
      flush_dirty_valid_o <= 1'b0;
      flush_dirty_way_o   <= '0;
    end else begin
      flush_valid_o       <= flush_p3_i && (flush_clean_i || flush_dirty_i);
      flush_set_o         <= flush_p3_i ? flush_set_i : '0;
      flush_grp_o         <= flush_p3_i ? flush_grp_i : '0;
      flush_clean_valid_o <= flush_p3_i && flush_clean_i;
      flush_clean_way_o   <= (flush_p3_i && flush_clean_i) ? flush_clean_way_i : '0;
      flush_dirty_valid_o <= flush_p3_i && flush_dirty_i;
      flush_dirty_way_o   <= (flush_p3_i && flush_dirty_i) ? flush_dirty_way_i : '0;
    end
  end

  // Way groups closing and opening
  //
  // A pass picks its victim among open groups in P2 and replays in P3 if the group closed in
  // between. We delay a closing by one cycle and an opening by two so that each comes out with the
  // first P4 result it governs, and the scoreboard must apply it before that result.
  logic [N_WAYGRP-1:0] shut;
  logic [N_WAYGRP-1:0] shut_q;
  logic [N_WAYGRP-1:0] opened_q;
  logic [N_WAYGRP-1:0] off_req_q;

  assign shut = grp_closed_i | grp_off_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shut_q          <= '0;
      opened_q        <= '0;
      off_req_q       <= '0;
      grp_close_o     <= '0;
      grp_close_due_o <= '0;
      grp_open_o      <= '0;
    end else begin
      shut_q          <= shut;
      opened_q        <= shut_q & ~shut;
      off_req_q       <= off_req_i;
      grp_close_o     <= shut & ~shut_q;
      grp_close_due_o <= off_req_i & ~off_req_q & ~shut_q;
      grp_open_o      <= opened_q;
    end
  end

  // Opening of a withdrawn power-down
  //
  // We work this out from OFF_REQ and the walk's handshake alone, not from the group's state. The
  // group opens in the cycle after the later of two cycles: the first in which OFF_REQ reads clear,
  // and the one in which the group's last flush pass writes its tag row in P3. A pass still on
  // offer when OFF_REQ clears is issued anyway, so it counts too.
  logic [N_WAYGRP-1:0] withdraw;
  logic [N_WAYGRP-1:0] offered;
  logic [N_WAYGRP-1:0] last_offer_q;
  logic [N_WAYGRP-1:0] flush_busy;
  logic [N_WAYGRP-1:0] waiting_q;
  logic [N_WAYGRP-1:0] due_q;
  logic [N_WAYGRP-1:0] due_p2;
  logic [N_WAYGRP-1:0] due_p3_q;
  logic                flush_p1_q;
  logic                flush_p2_q;
  logic                flush_p3_q;
  logic [         1:0] flush_p1_grp_q;
  logic [         1:0] flush_p2_grp_q;
  logic [         1:0] flush_p3_grp_q;

  assign withdraw = off_req_q & ~off_req_i & ~grp_off_i;

  always_comb begin
    for (int unsigned g = 0; g < N_WAYGRP; g++) begin
      offered[g] = flush_offer_i && flush_offer_grp_i == 2'(g);
      flush_busy[g] = offered[g]
                    || (flush_p1_q && flush_p1_grp_q == 2'(g))
                    || (flush_p2_q && flush_p2_grp_q == 2'(g));
    end
  end

  assign due_p2 = due_q & ~off_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q      <= '0;
      last_offer_q   <= '0;
      due_q          <= '0;
      due_p3_q       <= '0;
      grp_open_due_o <= '0;
      flush_p1_q     <= 1'b0;
      flush_p2_q     <= 1'b0;
      flush_p3_q     <= 1'b0;
      flush_p1_grp_q <= '0;
      flush_p2_grp_q <= '0;
      flush_p3_grp_q <= '0;
    end else begin
      waiting_q      <= (waiting_q | withdraw) & flush_busy & ~off_req_i;
      last_offer_q   <= (withdraw | last_offer_q) & offered & {N_WAYGRP{!flush_ready_i}};
      due_q          <= (waiting_q | withdraw) & ~flush_busy & ~off_req_i;
      due_p3_q       <= due_p2;
      grp_open_due_o <= due_p3_q;
      flush_p1_q     <= flush_offer_i && flush_ready_i;
      flush_p2_q     <= flush_p1_q;
      flush_p3_q     <= flush_p2_q;
      flush_p1_grp_q <= flush_offer_grp_i;
      flush_p2_grp_q <= flush_p1_grp_q;
      flush_p3_grp_q <= flush_p2_grp_q;
    end
  end

  // After a withdrawal the walk may finish the pass it was offering, and offer no other
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((waiting_q & offered & ~last_offer_q) == '0)
      else
        $error(
            "pass monitor: flush pass of group %0d offered after its power-down was withdrawn",
            flush_offer_grp_i
        );
    end
  end

  // The flush passes followed from the handshake must reach P3 as the pipeline's own do
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (flush_p3_i == flush_p3_q && (!flush_p3_q || flush_grp_i == flush_p3_grp_q))
      else
        $error(
            "pass monitor: flush pass in P3 %0b group %0d, issued three cycles ago %0b group %0d",
            flush_p3_i,
            flush_grp_i,
            flush_p3_q,
            flush_p3_grp_q
        );
    end
  end

  // A tracker in the decided one-hot must be the one whose result is taken, or the scoreboard
  // would tie the pass to the wrong tracker
  always_ff @(posedge clk_i) begin
    if (rst_ni && decided_i != '0) begin
      assert (taken && decided_i == (N_TRK'(1) << res_trk_i))
      else
        $error(
            "pass monitor: decided one-hot %h, taken %0b for tracker %0d",
            decided_i,
            taken,
            res_trk_i
        );
    end
  end

  // The flush pass's ways belong to its own group, and no tracker result can share its cycle
  always_ff @(posedge clk_i) begin
    if (rst_ni && flush_valid_o) begin
      assert (!res_ok_i
              && (!flush_clean_valid_o || flush_clean_way_o[WAY_W-1-:2] == flush_grp_o)
              && (!flush_dirty_valid_o || flush_dirty_way_o[WAY_W-1-:2] == flush_grp_o))
      else
        $error(
            "pass monitor: flush pass set %h group %0d clean %0b/%0d dirty %0b/%0d result %0b",
            flush_set_o,
            flush_grp_o,
            flush_clean_valid_o,
            flush_clean_way_o,
            flush_dirty_valid_o,
            flush_dirty_way_o,
            res_ok_i
        );
    end
  end

endmodule

// The monitor sits in the testbench top and reads the POC queue and the tag pipeline by
// hierarchical reference. It is bound from here so that the gate-level runs, whose netlist has no
// such names, leave it out.
bind shn_hnf_tb shn_hnf_pass_monitor u_pass_monitor (
    .clk_i              (node_clk),
    .rst_ni             (node_rst_n),
    .alloc_valid_i      (u_dut.u_poc.alloc_valid_i),
    .alloc_trk_i        (u_dut.u_poc.alloc_trk_i),
    .alloc_i            (u_dut.u_poc.alloc_i),
    .res_ok_i           (u_dut.u_poc.res_ok),
    .res_trk_i          (u_dut.u_poc.res_i.trk),
    .res_kind_i         (u_dut.u_poc.res_i.kind),
    .res_replay_i       (u_dut.u_poc.res_i.replay),
    .decided_i          (u_dut.u_poc.decided),
    .retire_i           (u_dut.u_poc.retire),
    .flush_p3_i         (u_dut.u_pipe.flush_done_valid_o),
    .flush_set_i        (u_dut.u_pipe.u_tag_array.wr_set_i),
    .flush_grp_i        (u_dut.u_pipe.u_commit.p3_q.grp),
    .flush_clean_i      (u_dut.u_pipe.u_commit.p3_q.clean_any),
    .flush_clean_way_i  (u_dut.u_pipe.u_commit.p3_q.clean_way),
    .flush_dirty_i      (u_dut.u_pipe.u_commit.flush_req),
    .flush_dirty_way_i  (u_dut.u_pipe.u_commit.p3_q.vic_way),
    .flush_offer_i      (u_dut.flush_valid),
    .flush_ready_i      (u_dut.flush_ready),
    .flush_offer_grp_i  (u_dut.flush_grp),
    .off_req_i          (u_dut.cfg.waygrp_off_req),
    .grp_closed_i       (u_dut.u_pipe.grp_closed),
    .grp_off_i          (u_dut.grp_off),
    .alloc_valid_o      (),
    .alloc_trk_o        (),
    .alloc_kind_o       (),
    .alloc_src_o        (),
    .alloc_txn_id_o     (),
    .alloc_addr_o       (),
    .pass_valid_o       (),
    .pass_trk_o         (),
    .pass_kind_o        (),
    .retire_o           (),
    .flush_valid_o      (),
    .flush_set_o        (),
    .flush_grp_o        (),
    .flush_clean_valid_o(),
    .flush_clean_way_o  (),
    .flush_dirty_valid_o(),
    .flush_dirty_way_o  (),
    .grp_close_o        (),
    .grp_close_due_o    (),
    .grp_open_o         (),
    .grp_open_due_o     ()
);
