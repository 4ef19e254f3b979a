// Point-of-coherence queue: 64 trackers, the address hazard CAM and the schedulers
// that feed the tag pipeline and the units. Each command port has its own arbiter,
// so passes, snoops, memory, data-array and response commands of different trackers
// go out in the same cycle. Completions are routed to their tracker by index and
// dropped with a protocol error when that tracker does not expect them.
module shn_poc_queue
  import shn_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  shn_cfg_t                               cfg_i,
    input  logic           [NID_W-1:0]             node_id_i,
    input  logic                                   alloc_valid_i,
    input  logic           [TRK_W-1:0]             alloc_trk_i,
    input  shn_trk_alloc_t                         alloc_i,
    output logic           [N_TRK-1:0]             trk_free_o,
    output logic           [N_TRK-1:0]             trk_wdata_o,
    output logic                                   pass_valid_o,
    output shn_pass_req_t                          pass_o,
    input  logic                                   pass_ready_i,
    input  logic                                   res_valid_i,
    input  shn_pass_res_t                          res_i,
    output shn_trk_lock_t  [N_TRK-1:0]             trk_lock_o,
    input  logic           [      1:0]             vcam_valid_i,
    input  logic           [      1:0][LINE_W-1:0] vcam_line_i,
    input  logic                                   vcam_pass_i,
    input  logic           [TRK_W-1:0]             vcam_next_trk_i,
    output logic           [      1:0]             vcam_hit_o,
    output logic                                   pass_demoted_o,
    output logic           [N_TRK-1:0][  LB_W-1:0] trk_lb_o,
    output logic           [N_TRK-1:0][  LB_W-1:0] trk_wdata_lb_o,
    output logic           [ N_LB-1:0]             lb_fill_o,
    output logic                                   snp_cmd_valid_o,
    output shn_snp_cmd_t                           snp_cmd_o,
    input  logic                                   snp_cmd_ready_i,
    input  logic                                   snp_done_valid_i,
    input  shn_snp_done_t                          snp_done_i,
    output logic                                   mem_cmd_valid_o,
    output shn_mem_cmd_t                           mem_cmd_o,
    input  logic                                   mem_cmd_ready_i,
    input  logic                                   mem_done_valid_i,
    input  shn_mem_done_t                          mem_done_i,
    output logic                                   da_cmd_valid_o,
    output shn_da_cmd_t                            da_cmd_o,
    input  logic                                   da_out_ready_i,
    input  logic                                   da_read_ready_i,
    input  logic                                   da_write_ready_i,
    input  logic                                   da_done_valid_i,
    input  shn_da_done_t                           da_done_i,
    output logic                                   rsp_cmd_valid_o,
    output shn_rsp_cmd_t                           rsp_cmd_o,
    input  logic                                   rsp_cmd_ready_i,
    input  logic           [      2:0]             ev_valid_i,
    input  shn_trk_ev_t    [      2:0]             ev_i,
    output logic                                   atom_cmd_valid_o,
    output shn_atom_cmd_t                          atom_cmd_o,
    input  logic                                   atom_cmd_ready_i,
    input  logic                                   atom_done_valid_i,
    input  logic           [TRK_W-1:0]             atom_done_trk_i,
    input  logic                                   atom_illegal_i,
    output logic                                   lb_alloc_req_o,
    output logic                                   lb_alloc_pair_o,
    input  logic                                   lb_alloc_ready_i,
    input  logic                                   lb_alloc_pair_ready_i,
    input  logic           [ LB_W-1:0]             lb_alloc_idx_i,
    input  logic           [ LB_W-1:0]             lb_alloc_pair_idx_i,
    output logic                                   lb_free_valid_o,
    output logic           [ LB_W-1:0]             lb_free_idx_o,
    input  logic                                   wbq_release_i,
    input  logic                                   turn_wake_valid_i,
    input  logic           [TRK_W-1:0]             turn_wake_trk_i,
    output logic           [  TRK_W:0]             occupancy_o,
    output logic                                   proto_err_o,
    output logic                                   busy_o
);

  `include "shn_assert.svh"

  // Tracker state seen by the queue
  logic          [N_TRK-1:0]             busy;
  logic          [N_TRK-1:0]             retire;
  logic          [N_TRK-1:0]             head;
  logic          [N_TRK-1:0][LINE_W-1:0] line;
  logic          [N_TRK-1:0]             lb_valid;
  logic          [N_TRK-1:0]             lb_merge;
  logic          [N_TRK-1:0]             alloc_onehot;
  logic                                  alloc_take;
  logic                                  alloc_illegal;

  // Requests and grants
  logic          [N_TRK-1:0]             pass_req;
  logic          [N_TRK-1:0]             lb_req;
  logic          [N_TRK-1:0]             lb_pair;
  logic          [N_TRK-1:0]             lb_free_req;
  logic          [N_TRK-1:0]             snp_req;
  logic          [N_TRK-1:0]             mem_req;
  logic          [N_TRK-1:0]             da_req;
  logic          [N_TRK-1:0]             rsp_req;
  logic          [N_TRK-1:0]             atom_req;
  logic          [N_TRK-1:0]             pass_gnt;
  logic          [N_TRK-1:0]             pass_held;
  logic          [N_TRK-1:0]             lb_gnt;
  logic                                  lb_alloc_gnt;
  logic                                  da_cmd_ready;
  logic          [N_TRK-1:0]             lb_free_gnt;
  logic          [N_TRK-1:0]             snp_gnt;
  logic          [N_TRK-1:0]             mem_gnt;
  logic          [N_TRK-1:0]             da_gnt;
  logic          [N_TRK-1:0]             rsp_gnt;
  logic          [N_TRK-1:0]             atom_gnt;
  logic          [N_TRK-1:0]             snp_held;
  logic          [N_TRK-1:0]             mem_held;
  logic          [N_TRK-1:0]             rsp_held;

  shn_pass_req_t [N_TRK-1:0]             pass_all;
  shn_snp_cmd_t  [N_TRK-1:0]             snp_all;
  shn_mem_cmd_t  [N_TRK-1:0]             mem_all;
  shn_da_cmd_t   [N_TRK-1:0]             da_all;
  shn_rsp_cmd_t  [N_TRK-1:0]             rsp_all;
  shn_atom_cmd_t [N_TRK-1:0]             atom_all;
  logic          [N_TRK-1:0][  LB_W-1:0] alt_lb;
  logic          [N_TRK-1:0]             alt_free_req;
  logic          [N_TRK-1:0]             alt_free_gnt;
  logic                                  alt_free_valid;
  logic                                  main_free_valid;

  // Completions each tracker accepts now
  logic          [N_TRK-1:0]             exp_res;
  logic          [N_TRK-1:0]             exp_snp;
  logic          [N_TRK-1:0]             exp_mem;
  shn_mem_kind_e [N_TRK-1:0]             exp_mem_kind;
  logic          [N_TRK-1:0]             exp_da;
  logic          [N_TRK-1:0]             exp_ack;
  logic          [N_TRK-1:0]             exp_wdata;
  logic          [N_TRK-1:0]             exp_rsp;
  logic          [N_TRK-1:0]             exp_atom;

  // Allocation. A request that ingress drops comes marked illegal and gets no tracker.
  assign alloc_illegal = alloc_valid_i && alloc_i.kind == TRK_REQ && alloc_i.cls == CLS_ILLEGAL;
  assign alloc_take = alloc_valid_i && !alloc_illegal;
  assign alloc_onehot = alloc_take ? (N_TRK'(1) << alloc_trk_i) : '0;

  // Completion routing
  logic res_ok;
  logic snp_ok;
  logic mem_ok;
  logic da_ok;
  logic atom_ok;
  shn_atom_done_t atom_done;
  logic [2:0] ev_ok;
  logic [2:0] ev_kind_ok;

  assign res_ok = res_valid_i && exp_res[res_i.trk];
  assign snp_ok = snp_done_valid_i && exp_snp[snp_done_i.trk];
  assign mem_ok = mem_done_valid_i && exp_mem[mem_done_i.trk]
      && exp_mem_kind[mem_done_i.trk] == mem_done_i.kind;
  assign da_ok = da_done_valid_i && exp_da[da_done_i.trk];
  assign atom_ok = atom_done_valid_i && exp_atom[atom_done_trk_i];
  assign atom_done = '{trk: atom_done_trk_i, illegal: atom_illegal_i};
  assign ev_kind_ok[0] = ev_i[0].ev == EV_COMP_ACK;
  assign ev_kind_ok[1] = ev_i[1].ev inside {EV_WDATA, EV_WDATA_CANCEL};
  assign ev_kind_ok[2] = ev_i[2].ev == EV_RSP_SENT;
  assign ev_ok[0] = ev_valid_i[0] && ev_kind_ok[0] && exp_ack[ev_i[0].trk];
  assign ev_ok[1] = ev_valid_i[1] && ev_kind_ok[1] && exp_wdata[ev_i[1].trk];
  assign ev_ok[2] = ev_valid_i[2] && ev_kind_ok[2] && exp_rsp[ev_i[2].trk];

  // Trackers
  for (genvar t = 0; t < N_TRK; t++) begin : g_trk
    // Each tracker checks its own expectation of a completion. The *_ok terms pick the
    // expectation by index across all 64 trackers, and on a completion's path into the tracker
    // that pick missed the clock.
    logic [2:0] ev_here;
    logic       res_here;
    logic       snp_here;
    logic       mem_here;
    logic       da_here;
    logic       atom_here;
    logic       turn_here;

    assign ev_here[0] = ev_valid_i[0] && ev_i[0].trk == TRK_W'(t) && ev_kind_ok[0] && exp_ack[t];
    assign ev_here[1] = ev_valid_i[1] && ev_i[1].trk == TRK_W'(t) && ev_kind_ok[1]
        && exp_wdata[t];
    assign ev_here[2] = ev_valid_i[2] && ev_i[2].trk == TRK_W'(t) && ev_kind_ok[2] && exp_rsp[t];
    assign res_here = res_valid_i && res_i.trk == TRK_W'(t) && exp_res[t];
    assign snp_here = snp_done_valid_i && snp_done_i.trk == TRK_W'(t) && exp_snp[t];
    assign mem_here = mem_done_valid_i && mem_done_i.trk == TRK_W'(t) && exp_mem[t]
        && exp_mem_kind[t] == mem_done_i.kind;
    assign da_here = da_done_valid_i && da_done_i.trk == TRK_W'(t) && exp_da[t];
    assign atom_here = atom_done_valid_i && atom_done_trk_i == TRK_W'(t) && exp_atom[t];

    // The turn for the kept write-back queue entry wakes its holder as a release would
    assign turn_here = turn_wake_valid_i && turn_wake_trk_i == TRK_W'(t);

    shn_trk_entry #(
        .IDX(t)
    ) u_entry (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .alloc_i         (alloc_onehot[t]),
        .alloc_data_i    (alloc_i),
        .head_i          (head[t]),
        .pass_gnt_i      (pass_gnt[t]),
        .pass_held_i     (pass_held[t]),
        .res_valid_i     (res_here),
        .res_i           (res_i),
        .wbq_release_i   (wbq_release_i || turn_here),
        .lb_gnt_i        (lb_gnt[t] && lb_alloc_gnt),
        .lb_idx_i        (lb_alloc_idx_i),
        .lb_pair_idx_i   (lb_alloc_pair_idx_i),
        .lb_free_gnt_i   (lb_free_gnt[t]),
        .alt_free_gnt_i  (alt_free_gnt[t] && !main_free_valid),
        .snp_gnt_i       (snp_gnt[t]),
        .mem_gnt_i       (mem_gnt[t]),
        .da_gnt_i        (da_gnt[t] && da_cmd_ready),
        .rsp_gnt_i       (rsp_gnt[t]),
        .snp_done_valid_i(snp_here),
        .snp_done_i      (snp_done_i),
        .mem_done_valid_i(mem_here),
        .mem_done_i      (mem_done_i),
        .da_done_valid_i (da_here),
        .da_done_i       (da_done_i),
        .ev_valid_i      (ev_here),
        .ev_i            (ev_i),
        .alu_gnt_i       (atom_gnt[t] && atom_cmd_ready_i),
        .alu_done_valid_i(atom_here),
        .alu_done_i      (atom_done),
        .busy_o          (busy[t]),
        .retire_o        (retire[t]),
        .line_o          (line[t]),
        .lock_o          (trk_lock_o[t]),
        .lb_valid_o      (lb_valid[t]),
        .lb_o            (trk_lb_o[t]),
        .wdata_lb_o      (trk_wdata_lb_o[t]),
        .lb_merge_o      (lb_merge[t]),
        .pass_req_o      (pass_req[t]),
        .pass_o          (pass_all[t]),
        .lb_req_o        (lb_req[t]),
        .lb_pair_o       (lb_pair[t]),
        .lb_free_req_o   (lb_free_req[t]),
        .alt_free_req_o  (alt_free_req[t]),
        .alt_lb_o        (alt_lb[t]),
        .snp_req_o       (snp_req[t]),
        .snp_cmd_o       (snp_all[t]),
        .mem_req_o       (mem_req[t]),
        .mem_cmd_o       (mem_all[t]),
        .da_req_o        (da_req[t]),
        .da_cmd_o        (da_all[t]),
        .rsp_req_o       (rsp_req[t]),
        .rsp_cmd_o       (rsp_all[t]),
        .alu_req_o       (atom_req[t]),
        .alu_cmd_o       (atom_all[t]),
        .exp_res_o       (exp_res[t]),
        .exp_snp_o       (exp_snp[t]),
        .exp_mem_o       (exp_mem[t]),
        .exp_mem_kind_o  (exp_mem_kind[t]),
        .exp_da_o        (exp_da[t]),
        .exp_ack_o       (exp_ack[t]),
        .exp_wdata_o     (exp_wdata[t]),
        .exp_rsp_o       (exp_rsp[t]),
        .exp_alu_o       (exp_atom[t])
    );
  end

  assign trk_free_o = ~busy;
  assign trk_wdata_o = exp_wdata;

  // Buffers whose SLC line read merges under the data already in them
  always_comb begin
    lb_fill_o = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (lb_merge[t]) begin
        lb_fill_o[trk_lb_o[t]] = 1'b1;
      end
    end
  end

  // Same-line chains and victim search
  logic                        alloc_head;
  logic [N_TRK-1:0][N_TRK-1:0] trk_older;
  logic [N_TRK-1:0]            decided;

  assign decided = (res_ok && res_i.replay == RPL_NONE) ? (N_TRK'(1) << res_i.trk) : '0;

  shn_hazard_cam u_cam (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_take),
      .alloc_trk_i    (alloc_trk_i),
      .alloc_line_i   (alloc_i.req.addr[PA_W-1:LINE_OFS_W]),
      .busy_i         (busy),
      .retire_i       (retire),
      .line_i         (line),
      .head_o         (head),
      .alloc_head_o   (alloc_head),
      .vcam_valid_i   (vcam_valid_i),
      .vcam_line_i    (vcam_line_i),
      .vcam_pass_i    (vcam_pass_i),
      .vcam_next_trk_i(vcam_next_trk_i),
      .vcam_hit_o     (vcam_hit_o),
      .pass_demoted_o (pass_demoted_o),
      .older_i        (trk_older),
      .alloc_decided_i(alloc_i.kind != TRK_REQ),
      .decided_i      (decided)
  );

  // Pipeline passes: completing passes, then passes of flush trackers, then replays and first
  // passes together, oldest first. The tracker whose pass waits in the issue register is left out
  // of the pick. A tracker that a back-invalidation displaces from the head of its line stops
  // asking, but a pass already in the register stays there until the pipeline takes it, and the
  // pipeline then replays it.
  //
  // The victim search treats a flush tracker as decided from allocation, and an older tracker as
  // busy until it has decided, so passes replaying on either kind of line wait for that tracker's
  // own pass. A flush pass therefore goes ahead of every request pass, and a replay does not go
  // ahead of an older tracker's first pass. Otherwise three or more replaying passes of one SF set
  // can keep that pass out of the pipeline for ever.
  logic [N_TRK-1:0] pass_ask;
  logic [N_TRK-1:0] pass_open;
  logic [N_TRK-1:0] pass_complete;
  logic [N_TRK-1:0] pass_flush;
  logic [N_TRK-1:0] pass_class;
  logic [N_TRK-1:0] pass_oldest;

  assign pass_ask  = pass_req | pass_held;
  assign pass_open = pass_req & ~pass_held;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      pass_complete[t] = pass_open[t] && pass_all[t].kind == PASS_COMPLETE;
      pass_flush[t]    = pass_open[t] && pass_all[t].cls == CLS_FLUSH;
    end
    if (pass_complete != '0) begin
      pass_class = pass_complete;
    end else if (pass_flush != '0) begin
      pass_class = pass_flush;
    end else begin
      pass_class = pass_open;
    end
  end

  shn_age_matrix #(
      .N(N_TRK)
  ) u_age (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enter_i (alloc_onehot),
      .req_i   (pass_class),
      .oldest_o(pass_oldest),
      .older_o (trk_older)
  );

  // A request allocated while no tracker asks for a pass goes into the issue register in its
  // allocation cycle, with the payload its tracker will show, so the register costs an idle hit
  // no cycle. Requests that take a line buffer first, and those behind another tracker of their
  // line, wait for the ordinary pick.
  logic          fast_pass_valid;
  shn_pass_req_t fast_pass;

  assign fast_pass_valid = alloc_take && alloc_i.kind == TRK_REQ && alloc_head
      && !(alloc_i.cls inside {CLS_COPY_BACK, CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP, CLS_CMO, CLS_ATOMIC});

  always_comb begin
    fast_pass = '0;
    fast_pass.trk = alloc_trk_i;
    fast_pass.kind = PASS_FIRST;
    fast_pass.cls = alloc_i.cls;
    fast_pass.opcode = alloc_i.req.opcode;
    fast_pass.line = alloc_i.req.addr[PA_W-1:LINE_OFS_W];
    fast_pass.src_id = alloc_i.req.src_id;
    fast_pass.part_id = alloc_i.req.part_id;
    fast_pass.excl = alloc_i.req.excl;
    fast_pass.instr = alloc_i.req.instr;
    fast_pass.stash_target = alloc_i.req.stash_nid[CL_W-1:0];
    fast_pass.atomic_legal = shn_atomic_legal(alloc_i.req.opcode, alloc_i.req.atomic_op,
                                              alloc_i.req.size, alloc_i.req.addr[LINE_OFS_W-1:0]);
  end

  // Replays and first passes take turns between the oldest tracker that asks and a round robin
  // over all that ask. In age order alone, older passes that replay at once on the line of a
  // tracker that cannot have its pass yet could keep a younger pass out for ever, and the younger
  // tracker may hold the line buffer that the blocking tracker waits for. The round robin issues
  // every asking pass within 64 of its turns. Completing passes and flush trackers keep age order.
  logic             pass_low;
  logic             pass_load;
  logic             pass_rr_turn_q;
  logic [N_TRK-1:0] pass_rr_gnt;
  logic [N_TRK-1:0] pass_pick;
  logic [TRK_W-1:0] unused_pass_rr_idx;
  logic             unused_pass_rr_valid;

  assign pass_low  = (pass_complete == '0) && (pass_flush == '0);
  assign pass_load = !pass_valid_o || pass_ready_i;
  assign pass_pick = (pass_low && pass_rr_turn_q) ? pass_rr_gnt : pass_oldest;

  shn_rr_arb #(
      .N(N_TRK)
  ) u_pass_rr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pass_open),
      .advance_i  (pass_load && pass_low && pass_rr_turn_q),
      .gnt_o      (pass_rr_gnt),
      .gnt_idx_o  (unused_pass_rr_idx),
      .gnt_valid_o(unused_pass_rr_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_rr_turn_q <= 1'b0;
    end else if (pass_load && pass_low && (pass_open != '0)) begin
      pass_rr_turn_q <= !pass_rr_turn_q;
    end
  end

`ifndef SYNTHESIS
  // A tracker that asks for a replay or first pass is issued within two turns of every tracker
  for (genvar t = 0; t < N_TRK; t++) begin : g_pass_wait
    logic [7:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!pass_open[t] || (pass_load && pass_pick[t])) begin
        wait_q <= '0;
      end else if (pass_load && pass_low) begin
        wait_q <= wait_q + 8'd1;
      end
    end

    `SHN_ASSERT(a_poc_pass_wait_bound, wait_q <= 8'(2 * N_TRK + 1), clk_i, rst_ni)
  end
`endif

  shn_poc_issue #(
      .N        (N_TRK),
      .W        ($bits(shn_pass_req_t)),
      .AGE_ORDER(1'b1)
  ) u_pass_issue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pass_ask),
      .oldest_i(pass_pick),
      .data_i  (pass_all),
      .fast_valid_i(fast_pass_valid),
      .fast_sel_i (alloc_onehot),
      .fast_data_i(fast_pass),
      .held_o  (pass_held),
      .valid_o (pass_valid_o),
      .data_o  (pass_o),
      .ready_i (pass_ready_i),
      .gnt_o   (pass_gnt)
  );

  // Unit command ports
  shn_poc_issue #(
      .N(N_TRK),
      .W($bits(shn_snp_cmd_t))
  ) u_snp_issue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (snp_req),
      .oldest_i('0),
      .data_i  (snp_all),
      .fast_valid_i(1'b0),
      .fast_sel_i ('0),
      .fast_data_i('0),
      .held_o  (snp_held),
      .valid_o (snp_cmd_valid_o),
      .data_o  (snp_cmd_o),
      .ready_i (snp_cmd_ready_i),
      .gnt_o   (snp_gnt)
  );

  shn_poc_issue #(
      .N(N_TRK),
      .W($bits(shn_mem_cmd_t))
  ) u_mem_issue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (mem_req),
      .oldest_i('0),
      .data_i  (mem_all),
      .fast_valid_i(1'b0),
      .fast_sel_i ('0),
      .fast_data_i('0),
      .held_o  (mem_held),
      .valid_o (mem_cmd_valid_o),
      .data_o  (mem_cmd_o),
      .ready_i (mem_cmd_ready_i),
      .gnt_o   (mem_gnt)
  );

  // The data array has one queue per kind of command, each with its own ready
  always_comb begin
    unique case (da_cmd_o.op)
      DA_READ_OUT: da_cmd_ready = da_out_ready_i;
      DA_WRITE_LB: da_cmd_ready = da_write_ready_i;
      default:     da_cmd_ready = da_read_ready_i;
    endcase
  end

  // The data-array port keeps a plain arbiter. An issue register here would bring the SLC hit
  // on an idle node to 15 cycles, past the 14 that the node must meet. The arbiter selects the
  // command itself, in two levels, to keep the command's path into the data array short.
  shn_poc_mux_arb #(
      .N(N_TRK),
      .T(shn_da_cmd_t)
  ) u_da_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (da_req),
      .data_i (da_all),
      .ready_i(da_cmd_ready),
      .valid_o(da_cmd_valid_o),
      .gnt_o  (da_gnt),
      .data_o (da_cmd_o)
  );
  shn_poc_issue #(
      .N(N_TRK),
      .W($bits(shn_rsp_cmd_t))
  ) u_rsp_issue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rsp_req),
      .oldest_i('0),
      .data_i  (rsp_all),
      .fast_valid_i(1'b0),
      .fast_sel_i ('0),
      .fast_data_i('0),
      .held_o  (rsp_held),
      .valid_o (rsp_cmd_valid_o),
      .data_o  (rsp_cmd_o),
      .ready_i (rsp_cmd_ready_i),
      .gnt_o   (rsp_gnt)
  );

  // Line buffers: the allocation is granted in the cycle it is asked for. The winner is not held
  // while the pool is empty, because a head that a back-invalidation displaces withdraws its
  // request, and a held grant would hand it the next free buffer.
  //
  // A tracker that needs two buffers gets both in one grant. When such a pair wins while fewer
  // than two are free, it reserves the pool: from then on only its request goes to the arbiter,
  // so single requests cannot keep taking the one free buffer. The reservation ends when the
  // pair is granted or its tracker stops asking.
  logic [TRK_W-1:0] lb_gnt_idx;
  logic [N_TRK-1:0] lb_ask;
  logic [N_TRK-1:0] lb_reserve_q;
  logic             lb_reserved;
  logic             lb_gnt_pair;

  assign lb_reserved = (lb_req & lb_reserve_q) != '0;
  assign lb_ask = lb_reserved ? (lb_req & lb_reserve_q) : lb_req;
  assign lb_gnt_pair = (lb_gnt & lb_pair) != '0;
  assign lb_alloc_pair_o = lb_gnt_pair;
  assign lb_alloc_gnt = lb_alloc_req_o && (lb_gnt_pair ? lb_alloc_pair_ready_i : lb_alloc_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_reserve_q <= '0;
    end else if (lb_alloc_gnt || !lb_gnt_pair) begin
      lb_reserve_q <= '0;
    end else begin
      lb_reserve_q <= lb_gnt;
    end
  end

  shn_rr_arb #(
      .N(N_TRK)
  ) u_lb_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lb_ask),
      .advance_i  (lb_alloc_gnt),
      .gnt_o      (lb_gnt),
      .gnt_idx_o  (lb_gnt_idx),
      .gnt_valid_o(lb_alloc_req_o)
  );

  shn_poc_arb #(
      .N(N_TRK)
  ) u_lb_free_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (lb_free_req),
      .oldest_i('0),
      .ready_i (1'b1),
      .valid_o (main_free_valid),
      .gnt_o   (lb_free_gnt)
  );

  // An atomic's second buffer is freed in a cycle that frees no other buffer
  shn_poc_arb #(
      .N(N_TRK)
  ) u_alt_free_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (alt_free_req),
      .oldest_i('0),
      .ready_i (!main_free_valid),
      .valid_o (alt_free_valid),
      .gnt_o   (alt_free_gnt)
  );

  assign lb_free_valid_o = main_free_valid || alt_free_valid;

  // Freed buffer index
  always_comb begin
    lb_free_idx_o = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      lb_free_idx_o |= lb_free_gnt[t] ? trk_lb_o[t] : '0;
      lb_free_idx_o |= (alt_free_gnt[t] && !main_free_valid) ? alt_lb[t] : '0;
    end
  end

  shn_poc_arb #(
      .N(N_TRK)
  ) u_atom_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (atom_req),
      .oldest_i('0),
      .ready_i (atom_cmd_ready_i),
      .valid_o (atom_cmd_valid_o),
      .gnt_o   (atom_gnt)
  );

  always_comb begin
    atom_cmd_o = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      atom_cmd_o |= atom_gnt[t] ? atom_all[t] : '0;
    end
  end

  // Status
  logic proto_err_q;
  logic proto_err;

  assign proto_err = alloc_illegal || (res_valid_i && !res_ok) || (snp_done_valid_i && !snp_ok)
      || (mem_done_valid_i && !mem_ok) || (da_done_valid_i && !da_ok) || (atom_done_valid_i && !atom_ok)
      || ((ev_valid_i & ~ev_ok) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= proto_err;
    end
  end

  assign proto_err_o = proto_err_q;

  always_comb begin
    occupancy_o = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      occupancy_o += (TRK_W + 1)'(busy[t]);
    end
  end

  assign busy_o = (busy != '0) || proto_err_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, node_id_i, snp_held, mem_held, rsp_held, lb_gnt_idx,
                          unused_pass_rr_idx, unused_pass_rr_valid};

  // Handshakes
  `SHN_ASSERT_HANDSHAKE(a_poc_pass_hold, pass_valid_o, pass_ready_i, pass_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_poc_snp_hold, snp_cmd_valid_o, snp_cmd_ready_i, snp_cmd_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_poc_mem_hold, mem_cmd_valid_o, mem_cmd_ready_i, mem_cmd_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_poc_da_hold, da_cmd_valid_o, da_cmd_ready, da_cmd_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_poc_rsp_hold, rsp_cmd_valid_o, rsp_cmd_ready_i, rsp_cmd_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_poc_atom_hold, atom_cmd_valid_o, atom_cmd_ready_i, atom_cmd_o, clk_i,
                        rst_ni)
  `SHN_ASSERT(a_poc_alloc_free, alloc_take |-> trk_free_o[alloc_trk_i], clk_i, rst_ni)

  // Buffers go only to the head of a line, and a held reservation is served before anyone else
  `SHN_ASSERT(a_poc_lb_head, (lb_gnt & ~head) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_poc_lb_reserved,
              lb_alloc_gnt && (lb_req & lb_reserve_q) != '0 |-> lb_gnt == lb_reserve_q, clk_i,
              rst_ni)

  // A command that moves data through a line buffer only goes out once it has one
  `SHN_ASSERT(
      a_poc_snp_has_lb,
      snp_cmd_valid_o |-> lb_valid[snp_cmd_o.trk] && trk_lb_o[snp_cmd_o.trk] == snp_cmd_o.lb,
      clk_i, rst_ni)
  `SHN_ASSERT(
      a_poc_mem_has_lb,
      mem_cmd_valid_o && mem_cmd_o.kind != MEM_READ_DMT |-> lb_valid[mem_cmd_o.trk] && trk_lb_o[mem_cmd_o.trk] == mem_cmd_o.lb,
      clk_i, rst_ni)
  `SHN_ASSERT(
      a_poc_da_has_lb,
      da_cmd_valid_o && da_cmd_o.op != DA_READ_OUT |-> lb_valid[da_cmd_o.trk] && trk_lb_o[da_cmd_o.trk] == da_cmd_o.lb,
      clk_i, rst_ni)
  `SHN_ASSERT(
      a_poc_rsp_has_lb,
      rsp_cmd_valid_o && rsp_cmd_o.kind == RC_COMP_DATA_LB |-> lb_valid[rsp_cmd_o.trk] && trk_lb_o[rsp_cmd_o.trk] == rsp_cmd_o.lb,
      clk_i, rst_ni)
  `SHN_ASSERT(
      a_poc_dbid_has_lb,
      rsp_cmd_valid_o && rsp_cmd_o.kind inside {RC_COMP_DBID, RC_DBID} |-> lb_valid[rsp_cmd_o.trk] && trk_wdata_lb_o[rsp_cmd_o.trk] == rsp_cmd_o.lb,
      clk_i, rst_ni)

  // Locks live exactly as long as their tracker
  for (genvar t = 0; t < N_TRK; t++) begin : g_lock_check
    `SHN_ASSERT(a_poc_lock_busy, (trk_lock_o[t].slc_valid || trk_lock_o[t].sf_valid) |-> busy[t],
                clk_i, rst_ni)
    `SHN_ASSERT(a_poc_retire_clears,
                retire[t] |=> !busy[t] && !trk_lock_o[t].slc_valid && !trk_lock_o[t].sf_valid,
                clk_i, rst_ni)
  end

  // Passes in flight, to check that every result belongs to one
  logic [TRK_W:0] passes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= '0;
    end else begin
      passes_q <= passes_q + (TRK_W + 1)'(pass_valid_o && pass_ready_i) - (TRK_W + 1)'(res_valid_i);
    end
  end

  `SHN_ASSERT(a_poc_res_after_pass, res_valid_i |-> passes_q != '0, clk_i, rst_ni)

endmodule
