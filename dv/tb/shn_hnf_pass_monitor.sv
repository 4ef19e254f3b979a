// Tracker events of the POC queue and flush passes of the tag pipeline for the cocotb scoreboard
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
    output logic           [    WAY_W-1:0] flush_dirty_way_o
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
    .flush_grp_i        (u_dut.u_pipe.p3_q.grp),
    .flush_clean_i      (u_dut.u_pipe.p3_q.clean_any),
    .flush_clean_way_i  (u_dut.u_pipe.p3_q.clean_way),
    .flush_dirty_i      (u_dut.u_pipe.flush_req),
    .flush_dirty_way_i  (u_dut.u_pipe.p3_q.vic_way),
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
    .flush_dirty_way_o  ()
);
