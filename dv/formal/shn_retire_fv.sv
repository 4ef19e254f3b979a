// One tracker with the pipeline's decision as its pass: every allocated tracker retires in time
module shn_retire_fv
  import shn_pkg::*;
#(
    // Longest wait for a grant or an answer, counted from the cycle it may first come
    parameter int unsigned LAT = 2,
    // Replays for want of a resource, after which every resource is free
    parameter int unsigned REPLAYS = 1,
    // Retirement depth, proved below
    parameter int unsigned DEPTH = 50,
    // Classes allocated: 0 for all, else one group of the list below
    parameter int unsigned GROUP = 0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    // Allocation
    input logic                 alloc_i,
    input shn_trk_alloc_t       alloc_data_i,
    // Grants, taken only while the tracker asks
    input logic                 pass_gnt_i,
    input logic                 lb_gnt_i,
    input logic     [ LB_W-1:0] lb_idx_i,
    input logic     [ LB_W-1:0] lb_pair_idx_i,
    input logic                 lb_free_gnt_i,
    input logic                 alt_free_gnt_i,
    input logic                 snp_gnt_i,
    input logic                 mem_gnt_i,
    input logic                 da_gnt_i,
    input logic                 rsp_gnt_i,
    input logic                 alu_gnt_i,
    // Completions, taken only while the tracker waits for them
    input logic                 res_valid_i,
    input logic                 wbq_release_i,
    input logic                 snp_done_valid_i,
    input shn_snp_done_t        snp_done_i,
    input logic                 mem_done_valid_i,
    input shn_resp_err_e        mem_err_i,
    input logic                 da_done_valid_i,
    input logic                 ack_valid_i,
    input logic                 wdata_valid_i,
    input logic                 wdata_cancel_i,
    input shn_resp_t            wdata_resp_i,
    input logic                 wdata_poison_i,
    input logic                 rsp_sent_i,
    input logic                 alu_done_valid_i,
    input logic                 alu_illegal_i,
    // What the pass finds in the arrays and resources
    input logic     [      2:0] enables_i,
    input logic                 slc_hit_i,
    input logic     [WAY_W-1:0] slc_hit_way_i,
    input logic                 slc_vic_found_i,
    input logic     [WAY_W-1:0] slc_vic_way_i,
    input logic                 slc_vic_shut_i,
    input logic                 sf_hit_i,
    input logic     [WAY_W-1:0] sf_way_i,
    input shn_tag_entry_t       slc_hit_entry_i,
    input shn_tag_entry_t       slc_vic_entry_i,
    input shn_sf_entry_t        sf_entry_i,
    input logic                 sf_vic_valid_i,
    input logic                 sf_vic_none_i,
    input logic                 sf_all_used_i,
    input logic     [WAY_W-1:0] sf_vic_way_i,
    input logic     [      1:0] vcam_hit_i,
    input logic                 wbq_hit_i,
    input logic                 wbq_full_i,
    input logic     [WBQ_W-1:0] wbq_idx_i,
    input logic                 bi_avail_i,
    input logic                 excl_pass_i
);

  // Tracker outputs
  logic           busy;
  logic           retire;
  logic [LINE_W-1:0] line;
  shn_trk_lock_t  lock;
  logic           lb_valid;
  logic [LB_W-1:0] lb;
  logic           lb_merge;
  logic           pass_req;
  shn_pass_req_t  pass;
  logic           lb_req;
  logic           lb_free_req;
  logic           alt_free_req;
  logic [LB_W-1:0] alt_lb;
  logic           snp_req;
  shn_snp_cmd_t   snp_cmd;
  logic           mem_req;
  shn_mem_cmd_t   mem_cmd;
  logic           da_req;
  shn_da_cmd_t    da_cmd;
  logic           rsp_req;
  shn_rsp_cmd_t   rsp_cmd;
  logic           alu_req;
  shn_atom_cmd_t  alu_cmd;
  logic           exp_res;
  logic           exp_snp;
  logic           exp_mem;
  shn_mem_kind_e  exp_mem_kind;
  logic           exp_da;
  logic           exp_ack;
  logic           exp_wdata;
  logic           exp_rsp;
  logic           exp_alu;

  // Grants and completions as the queue routes them
  logic           pass_gnt;
  logic           lb_gnt;
  logic           lb_free_gnt;
  logic           alt_free_gnt;
  logic           snp_gnt;
  logic           mem_gnt;
  logic           da_gnt;
  logic           rsp_gnt;
  logic           alu_gnt;
  logic           res_valid;
  logic           snp_done_valid;
  logic           mem_done_valid;
  logic           da_done_valid;
  logic           alu_done_valid;
  logic [2:0]     ev_valid;
  shn_trk_ev_t [2:0] ev;
  shn_mem_done_t  mem_done;
  shn_da_done_t   da_done;
  shn_atom_done_t alu_done;
  shn_pass_res_t  res;

  // Requester state seen by the environment
  logic           resp_seen_q;
  logic           dbid_seen_q;
  shn_rsp_kind_e  rsp_kind_q;
  shn_snp_op_e    snp_op_q;
  logic           snp_fwd_q;
  shn_da_op_e     da_op_q;
  shn_req_cls_e   cls_q;
  shn_trk_alloc_t alloc_q;
  logic           wbq_wait_q;

  assign pass_gnt     = pass_gnt_i && pass_req;
  assign lb_gnt       = lb_gnt_i && lb_req;
  assign lb_free_gnt  = lb_free_gnt_i && lb_free_req;
  assign alt_free_gnt = alt_free_gnt_i && alt_free_req;
  assign snp_gnt      = snp_gnt_i && snp_req;
  assign mem_gnt      = mem_gnt_i && mem_req;
  assign da_gnt       = da_gnt_i && da_req;
  assign rsp_gnt      = rsp_gnt_i && rsp_req;
  assign alu_gnt      = alu_gnt_i && alu_req;

  assign res_valid      = res_valid_i && exp_res;
  assign snp_done_valid = snp_done_valid_i && exp_snp;
  assign mem_done_valid = mem_done_valid_i && exp_mem;
  assign da_done_valid  = da_done_valid_i && exp_da;
  assign alu_done_valid = alu_done_valid_i && exp_alu;

  // CompAck follows the response, and write data follows DBIDResp or CompDBIDResp
  logic ack_allowed;
  logic wdata_allowed;

  assign ack_allowed   = exp_ack && resp_seen_q;
  assign wdata_allowed = exp_wdata && dbid_seen_q;

  assign ev_valid[0] = ack_valid_i && ack_allowed;
  assign ev_valid[1] = wdata_valid_i && wdata_allowed;
  assign ev_valid[2] = rsp_sent_i && exp_rsp;

  always_comb begin
    ev = '0;
    ev[0].ev = EV_COMP_ACK;
    ev[1].ev = wdata_cancel_i ? EV_WDATA_CANCEL : EV_WDATA;
    ev[1].resp = wdata_resp_i;
    ev[1].poison = wdata_poison_i;
    ev[2].ev = EV_RSP_SENT;
  end

  assign mem_done = '{trk: '0, kind: exp_mem_kind, err: mem_err_i};
  assign da_done  = '{trk: '0, op: da_op_q, poison: 1'b0};
  assign alu_done = '{trk: '0, illegal: alu_illegal_i};

  // The tracker heads its line from allocation. Its wait behind older trackers of the line is
  // the hazard proof's bound.
  shn_trk_entry #(
      .IDX(0)
  ) u_trk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc_i),
      .alloc_data_i    (alloc_data_i),
      .head_i          (1'b1),
      .pass_gnt_i      (pass_gnt),
      // A pass is granted straight from the request, so none waits in an issue register
      .pass_held_i     (1'b0),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .wbq_release_i   (wbq_release_i),
      .lb_gnt_i        (lb_gnt),
      .lb_idx_i        (lb_idx_i),
      .lb_pair_idx_i   (lb_pair_idx_i),
      .lb_free_gnt_i   (lb_free_gnt),
      .alt_free_gnt_i  (alt_free_gnt),
      .snp_gnt_i       (snp_gnt),
      .mem_gnt_i       (mem_gnt),
      .da_gnt_i        (da_gnt),
      .rsp_gnt_i       (rsp_gnt),
      .snp_done_valid_i(snp_done_valid),
      .snp_done_i      (snp_done_i),
      .mem_done_valid_i(mem_done_valid),
      .mem_done_i      (mem_done),
      .da_done_valid_i (da_done_valid),
      .da_done_i       (da_done),
      .ev_valid_i      (ev_valid),
      .ev_i            (ev),
      .alu_gnt_i       (alu_gnt),
      .alu_done_valid_i(alu_done_valid),
      .alu_done_i      (alu_done),
      .busy_o          (busy),
      .retire_o        (retire),
      .line_o          (line),
      .lock_o          (lock),
      .lb_valid_o      (lb_valid),
      .lb_o            (lb),
      .wdata_lb_o      (),
      .lb_merge_o      (lb_merge),
      .pass_req_o      (pass_req),
      .pass_o          (pass),
      .lb_req_o        (lb_req),
      .lb_pair_o       (),
      .lb_free_req_o   (lb_free_req),
      .alt_free_req_o  (alt_free_req),
      .alt_lb_o        (alt_lb),
      .snp_req_o       (snp_req),
      .snp_cmd_o       (snp_cmd),
      .mem_req_o       (mem_req),
      .mem_cmd_o       (mem_cmd),
      .da_req_o        (da_req),
      .da_cmd_o        (da_cmd),
      .rsp_req_o       (rsp_req),
      .rsp_cmd_o       (rsp_cmd),
      .alu_req_o       (alu_req),
      .alu_cmd_o       (alu_cmd),
      .exp_res_o       (exp_res),
      .exp_snp_o       (exp_snp),
      .exp_mem_o       (exp_mem),
      .exp_mem_kind_o  (exp_mem_kind),
      .exp_da_o        (exp_da),
      .exp_ack_o       (exp_ack),
      .exp_wdata_o     (exp_wdata),
      .exp_rsp_o       (exp_rsp),
      .exp_alu_o       (exp_alu)
  );

  // Pass in the pipeline: the request as the pipeline took it, decided on what the arrays hold
  shn_pass_req_t pass_q;
  logic [2:0]    enables_q;
  logic [1:0]    replays_q;
  logic          resources_free;

  always_ff @(posedge clk_i) begin
    enables_q <= enables_i;
    if (pass_gnt) begin
      pass_q <= pass;
    end
  end

  assign resources_free = (replays_q >= 2'(REPLAYS));

  logic          dec_fill;
  logic          dec_fill_dirty;
  logic          dec_mark_dirty;
  logic          dec_sf_upd;
  logic [WAY_W-1:0] dec_sf_way;
  shn_sf_entry_t dec_sf_entry;
  logic          dec_discard;

  // The tracker's own line in the SLC and the SF. The first pass may find it in any state. Later
  // passes find what the last decided pass left, because the line's head keeps every other pass
  // off it and the victim searches keep evictions off it.
  logic             line_known_q;
  logic             slc_hit_q;
  logic [WAY_W-1:0] slc_way_q;
  logic             slc_dirty_q;
  logic             sf_hit_q;
  logic [WAY_W-1:0] sf_way_q;
  shn_sf_entry_t    sf_entry_q;
  logic             slc_hit_d;
  logic [WAY_W-1:0] slc_way_d;
  logic             slc_dirty_d;
  logic             sf_hit_d;
  logic [WAY_W-1:0] sf_way_d;
  shn_sf_entry_t    sf_entry_d;

  always_comb begin
    slc_hit_d   = slc_hit_i;
    slc_way_d   = slc_hit_way_i;
    slc_dirty_d = slc_hit_entry_i.dirty;
    if (dec_mark_dirty) begin
      slc_dirty_d = 1'b1;
    end
    if (res.slc_clean && slc_hit_i) begin
      slc_dirty_d = 1'b0;
    end
    if (dec_fill) begin
      slc_hit_d   = 1'b1;
      slc_way_d   = slc_vic_way_i;
      slc_dirty_d = dec_fill_dirty;
    end else if (dec_discard) begin
      slc_hit_d = 1'b0;
    end
    sf_hit_d   = sf_hit_i;
    sf_way_d   = sf_way_i;
    sf_entry_d = sf_entry_i;
    if (dec_sf_upd) begin
      sf_hit_d   = dec_sf_entry.valid;
      sf_way_d   = dec_sf_way;
      sf_entry_d = dec_sf_entry;
    end
  end

  logic lookup_ok;

  always_comb begin
    lookup_ok = (!slc_hit_i || (slc_hit_entry_i.valid
                                && (slc_hit_entry_i.tag == shn_slc_tag(pass_q.line))))
        && (!sf_hit_i || (sf_entry_i.valid && (sf_entry_i.tag == shn_sf_tag(pass_q.line))));
    if (line_known_q) begin
      if ((slc_hit_i != slc_hit_q) || (sf_hit_i != sf_hit_q)) begin
        lookup_ok = 1'b0;
      end
      if (slc_hit_q
          && ((slc_hit_way_i != slc_way_q) || (slc_hit_entry_i.dirty != slc_dirty_q))) begin
        lookup_ok = 1'b0;
      end
      // Other passes of the set may clear the NRU bit
      if (sf_hit_q && ((sf_way_i != sf_way_q) || (sf_entry_i.presence != sf_entry_q.presence)
                       || (sf_entry_i.unique_flag != sf_entry_q.unique_flag))) begin
        lookup_ok = 1'b0;
      end
    end
  end

  shn_pipe_decide u_decide (
      .dmt_en_i        (enables_i[0]),
      .dct_en_i        (enables_i[1]),
      .instr_alloc_en_i(enables_i[2]),
      .slc_set_i       (shn_slc_set(pass_q.line)),
      .sf_set_i        (shn_sf_set(pass_q.line)),
      .slc_hit_i       (slc_hit_i),
      .slc_hit_way_i   (slc_hit_way_i),
      .slc_vic_found_i (slc_vic_found_i),
      .slc_vic_way_i   (slc_vic_way_i),
      .slc_vic_shut_i  (slc_vic_shut_i && !resources_free),
      .sf_hit_i        (sf_hit_i),
      .sf_way_i        (sf_way_i),
      .pass_i          (pass_q),
      .own_lock_i      (lock),
      .slc_hit_entry_i (slc_hit_entry_i),
      .slc_vic_entry_i (slc_vic_entry_i),
      .sf_entry_i      (sf_entry_i),
      .sf_vic_valid_i  (sf_vic_valid_i),
      .sf_vic_none_i   (sf_vic_none_i && !resources_free),
      .sf_all_used_i   (sf_all_used_i),
      .sf_vic_way_i    (sf_vic_way_i),
      .vcam_hit_i      (resources_free ? 2'b00 : vcam_hit_i),
      // The tracker heads its line from allocation, so no back-invalidation displaces it
      .demoted_i       (1'b0),
      .wbq_hit_i       (wbq_hit_i && !resources_free),
      .wbq_full_i      (wbq_full_i && !resources_free),
      .wbq_idx_i       (wbq_idx_i),
      .bi_avail_i      (bi_avail_i || resources_free),
      .excl_pass_i     (excl_pass_i),
      .res_o           (res),
      .slc_touch_o     (),
      .slc_fill_o      (dec_fill),
      .slc_fill_dirty_o(dec_fill_dirty),
      .slc_mark_dirty_o(dec_mark_dirty),
      .sf_upd_valid_o  (dec_sf_upd),
      .sf_upd_way_o    (dec_sf_way),
      .sf_upd_entry_o  (dec_sf_entry),
      .bi_valid_o      (),
      .wbq_valid_o     (),
      .wbq_victim_o    (),
      .part_inc_o      (),
      .part_dec_o      (),
      .slc_discard_o   (dec_discard),
      .excl_set_o      (),
      .excl_clear_o    (),
      .evict_o         (),
      .sf_alloc_o      ()
  );

  // Waits of the environment, each counted from the cycle its grant or answer may first come
  localparam int unsigned N_WAIT = 15;

  logic [N_WAIT-1:0]      wait_on;
  logic [N_WAIT-1:0]      wait_done;
  logic [N_WAIT-1:0][2:0] wait_q;

  assign wait_on = {
    pass_req,
    lb_req,
    lb_free_req,
    alt_free_req,
    snp_req,
    mem_req,
    da_req,
    rsp_req,
    alu_req,
    exp_res,
    wbq_wait_q,
    exp_snp,
    exp_mem,
    exp_da,
    exp_alu
  };

  assign wait_done = {
    pass_gnt,
    lb_gnt,
    lb_free_gnt,
    alt_free_gnt,
    snp_gnt,
    mem_gnt,
    da_gnt,
    rsp_gnt,
    alu_gnt,
    res_valid,
    wbq_release_i,
    snp_done_valid,
    mem_done_valid,
    da_done_valid,
    alu_done_valid
  };

  logic [2:0][2:0] ev_wait_q;
  logic [2:0]      ev_on;

  assign ev_on = {exp_rsp, wdata_allowed, ack_allowed};

  // Requester and pass bookkeeping, and the tracker's age
  logic [7:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      ev_wait_q   <= '0;
      replays_q   <= '0;
      resp_seen_q <= 1'b0;
      dbid_seen_q <= 1'b0;
      rsp_kind_q  <= RC_COMP;
      snp_op_q    <= SNP_SHARED;
      snp_fwd_q   <= 1'b0;
      da_op_q     <= DA_READ_OUT;
      cls_q       <= CLS_ILLEGAL;
      alloc_q     <= '0;
      wbq_wait_q  <= 1'b0;
      line_known_q <= 1'b0;
      slc_hit_q   <= 1'b0;
      slc_way_q   <= '0;
      slc_dirty_q <= 1'b0;
      sf_hit_q    <= 1'b0;
      sf_way_q    <= '0;
      sf_entry_q  <= '0;
      live_q      <= '0;
    end else if (alloc_i) begin
      cls_q       <= alloc_data_i.cls;
      alloc_q     <= alloc_data_i;
      snp_fwd_q   <= 1'b0;
      wbq_wait_q  <= 1'b0;
      line_known_q <= 1'b0;
      wait_q      <= '0;
      ev_wait_q   <= '0;
      replays_q   <= '0;
      resp_seen_q <= 1'b0;
      dbid_seen_q <= 1'b0;
      live_q      <= '0;
    end else begin
      for (int unsigned w = 0; w < N_WAIT; w++) begin
        wait_q[w] <= (wait_on[w] && !wait_done[w] && (wait_q[w] != '1)) ? wait_q[w] + 3'd1 :
                     (wait_on[w] && !wait_done[w]) ? wait_q[w] : 3'd0;
      end
      for (int unsigned e = 0; e < 3; e++) begin
        ev_wait_q[e] <= (ev_on[e] && !ev_valid[e] && (ev_wait_q[e] != '1)) ? ev_wait_q[e] + 3'd1 :
                        (ev_on[e] && !ev_valid[e]) ? ev_wait_q[e] : 3'd0;
      end
      if (res_valid && (res.replay != RPL_NONE) && (replays_q != '1)) begin
        replays_q <= replays_q + 2'd1;
      end
      if (rsp_gnt) begin
        rsp_kind_q <= rsp_cmd.kind;
      end
      if (snp_gnt) begin
        snp_op_q <= snp_cmd.op;
      end
      // A deciding pass that forwards, and a replay that waits for the write-back queue
      if (res_valid && (res.replay == RPL_NONE) && (pass_q.kind != PASS_COMPLETE)) begin
        snp_fwd_q <= res.snp_fwd;
      end
      if (res_valid && (res.replay == RPL_NONE)) begin
        line_known_q <= 1'b1;
        slc_hit_q    <= slc_hit_d;
        slc_way_q    <= slc_way_d;
        slc_dirty_q  <= slc_dirty_d;
        sf_hit_q     <= sf_hit_d;
        sf_way_q     <= sf_way_d;
        sf_entry_q   <= sf_entry_d;
      end
      if (res_valid && ((res.replay == RPL_WBQ_HIT)
                        || ((res.replay == RPL_WBQ_FULL) && (alloc_q.kind == TRK_BACK_INV)))) begin
        wbq_wait_q <= 1'b1;
      end else if (wbq_release_i) begin
        wbq_wait_q <= 1'b0;
      end
      if (da_gnt) begin
        da_op_q <= da_cmd.op;
      end
      // The requester has its response once the node, memory or a snooped cluster sent it
      if ((ev_valid[2] && (rsp_kind_q != RC_DBID))
          || (da_done_valid && (da_op_q == DA_READ_OUT))
          || (mem_done_valid && (exp_mem_kind == MEM_READ_DMT))
          || (snp_done_valid && snp_done_i.fwded)) begin
        resp_seen_q <= 1'b1;
      end
      if (ev_valid[2] && (rsp_kind_q inside {RC_DBID, RC_COMP_DBID})) begin
        dbid_seen_q <= 1'b1;
      end
      if (ev_valid[1]) begin
        dbid_seen_q <= 1'b0;
      end
      if (busy && (live_q != '1)) begin
        live_q <= live_q + 8'd1;
      end
    end
  end

  // Requests of the specification's classes, as ingress and the pipeline allocate them
  logic alloc_legal;
  logic req_legal;
  logic snp_done_legal;
  logic wdata_legal;

  always_comb begin
    req_legal = (alloc_data_i.cls == shn_classify(alloc_data_i.req.opcode))
        && (alloc_data_i.cls != CLS_ILLEGAL)
        && !((alloc_data_i.req.src_id >= NID_W'(N_CLUSTER))
             && (alloc_data_i.cls inside {CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK}));
    unique case (alloc_data_i.kind)
      TRK_REQ:      alloc_legal = req_legal;
      TRK_BACK_INV:
      alloc_legal = (alloc_data_i.cls == CLS_BACK_INV) && (alloc_data_i.bi_presence != '0);
      TRK_FLUSH:    alloc_legal = alloc_data_i.cls == CLS_FLUSH;
      default:      alloc_legal = 1'b0;
    endcase
  end

  // Class groups
  logic alloc_request;
  logic alloc_stash;
  logic alloc_in_group;

  assign alloc_request = alloc_data_i.kind == TRK_REQ;
  assign alloc_stash = alloc_request && alloc_data_i.req.stash_valid
      && (alloc_data_i.req.stash_nid < NID_W'(N_CLUSTER))
      && (alloc_data_i.req.opcode inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH});

  always_comb begin
    unique case (GROUP)
      1: alloc_in_group = alloc_request
          && (alloc_data_i.cls inside {CLS_READ, CLS_READ_ONCE, CLS_READ_NOSNP, CLS_READ_UNIQUE});
      2: alloc_in_group = alloc_request && (alloc_data_i.cls inside {CLS_DATALESS, CLS_EVICT});
      3: alloc_in_group = alloc_request && (alloc_data_i.cls == CLS_COPY_BACK);
      4: alloc_in_group = alloc_request && !alloc_stash
          && (alloc_data_i.cls inside {CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP});
      5: alloc_in_group = alloc_request && (alloc_data_i.cls == CLS_CMO);
      6: alloc_in_group = alloc_stash;
      7: alloc_in_group = alloc_request && (alloc_data_i.cls == CLS_ATOMIC)
          && (alloc_data_i.req.opcode != REQ_ATOMIC_STORE);
      8: alloc_in_group = alloc_request && (alloc_data_i.req.opcode == REQ_ATOMIC_STORE);
      9: alloc_in_group = !alloc_request;
      default: alloc_in_group = 1'b1;
    endcase
  end

  // A snoop answer carries dirty data only with data, is forwarded only for a forwarding snoop,
  // and accepts a stash only for SnpStash
  assign snp_done_legal = (!snp_done_i.data_dirty || snp_done_i.data_rcvd)
      && (!snp_done_i.fwded || (snp_fwd_q && (snp_op_q != SNP_STASH)))
      && (!snp_done_i.stash_accepted || (snp_op_q == SNP_STASH));

  // WriteDataCancel is allowed for WriteUnique and WriteNoSnp only
  assign wdata_legal = !wdata_cancel_i
      || (cls_q inside {CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP});

  // Class of the tracker, for the covers
  logic is_request;
  logic is_stash;

  assign is_request = alloc_q.kind == TRK_REQ;
  assign is_stash = is_request && alloc_q.req.stash_valid
      && (alloc_q.req.stash_nid < NID_W'(N_CLUSTER))
      && (alloc_q.req.opcode inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH});

  // Environment: legal allocations and answers, and every wait within LAT cycles
  logic env_ok;

  always_comb begin
    env_ok = (!alloc_i || (!busy && alloc_legal && alloc_in_group))
        && (!snp_done_valid || snp_done_legal)
        && (!ev_valid[1] || wdata_legal) && (!res_valid || lookup_ok);
    for (int unsigned w = 0; w < N_WAIT; w++) begin
      if (wait_on[w] && !wait_done[w] && (wait_q[w] >= 3'(LAT - 1))) begin
        env_ok = 1'b0;
      end
    end
    for (int unsigned e = 0; e < 3; e++) begin
      if (ev_on[e] && !ev_valid[e] && (ev_wait_q[e] >= 3'(LAT - 1))) begin
        env_ok = 1'b0;
      end
    end
  end

  // Properties
  logic retires_in_time;

  assign retires_in_time = !busy || (live_q <= 8'(DEPTH));

`ifdef FORMAL
  logic first_q = 1'b1;
  logic alloc_due_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (rst_ni) begin
      alloc_due_q <= 1'b0;
    end
  end

  // Environment
  always_comb begin
    if (first_q) begin
      m_reset : assume (!rst_ni);
    end else begin
      m_enables_stable : assume (enables_i == enables_q);
      m_reset_once : assume (rst_ni);
    end
    if (rst_ni) begin
      m_env_ok : assume (env_ok);
      // Allocation loads the tracker's whole state and this harness's own, so one tracker
      // allocated in the first cycle after reset stands for every allocated tracker
      m_alloc_first : assume (alloc_i == alloc_due_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_retires_in_time : assert (retires_in_time);
    end
  end

  // A tracker of every class retires under these assumptions
  always_comb begin
    if (rst_ni) begin
      c_read : cover (retire && is_request && (cls_q == CLS_READ));
      c_read_once : cover (retire && is_request && (cls_q == CLS_READ_ONCE));
      c_read_nosnp : cover (retire && is_request && (cls_q == CLS_READ_NOSNP));
      c_read_unique : cover (retire && is_request && (cls_q == CLS_READ_UNIQUE));
      c_dataless : cover (retire && is_request && (cls_q == CLS_DATALESS));
      c_evict : cover (retire && is_request && (cls_q == CLS_EVICT));
      c_copy_back : cover (retire && is_request && (cls_q == CLS_COPY_BACK));
      c_write_unique : cover (retire && is_request && (cls_q == CLS_WRITE_UNIQUE) && !is_stash);
      c_write_nosnp : cover (retire && is_request && (cls_q == CLS_WRITE_NOSNP));
      c_cmo : cover (retire && is_request && (cls_q == CLS_CMO));
      c_stash : cover (retire && is_stash);
      c_atomic : cover (retire && is_request && (cls_q == CLS_ATOMIC));
      c_back_inv : cover (retire && (alloc_q.kind == TRK_BACK_INV));
      c_flush : cover (retire && (alloc_q.kind == TRK_FLUSH));
    end
  end
`else
  // The testbench must keep to the environment of the proof
  a_sva_env_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);
  a_sva_retires_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retires_in_time);
`endif

endmodule
