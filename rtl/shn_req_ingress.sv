// Request ingress: decodes the request at the head of the REQ buffer and picks a tracker for it,
// or sends RetryAck when none of its type is free. The pick is registered for the POC queue, and
// that tracker stays out of later picks until its busy bit shows. Freed trackers are held for
// PCrdGrants chosen by the retry table. Back-invalidations from the pipeline are registered too,
// with a tracker that neither this cycle's request nor its grant can take, and go first.
module shn_req_ingress
  import shn_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  shn_cfg_t                               cfg_i,
    input  logic           [NID_W-1:0]             node_id_i,
    input  logic                                   req_valid_i,
    input  shn_req_flit_t                          req_flit_i,
    output logic                                   req_ready_o,
    input  logic           [N_TRK-1:0]             trk_free_i,
    output logic                                   alloc_valid_o,
    output logic           [TRK_W-1:0]             alloc_trk_o,
    output shn_trk_alloc_t                         alloc_o,
    input  logic                                   bi_req_valid_i,
    input  shn_trk_alloc_t                         bi_req_i,
    output logic                                   bi_avail_o,
    input  logic           [      1:0]             vcam_valid_i,
    input  logic           [      1:0][LINE_W-1:0] vcam_line_i,
    output logic                                   rsp_valid_o,
    output shn_rsp_flit_t                          rsp_flit_o,
    input  logic                                   rsp_ready_i,
    output logic                                   evt_retry_o,
    output logic                                   evt_pcrd_o,
    output logic                                   evt_alloc_o,
    output logic                                   err_valid_o,
    output logic           [      3:0]             err_code_o,
    output logic                                   busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned N_GEN_TRK = N_TRK - N_RSV_TRK;
  localparam logic [N_TRK-1:0] GEN_MASK = {{N_RSV_TRK{1'b0}}, {N_GEN_TRK{1'b1}}};
  localparam logic [N_TRK-1:0] RSV_MASK = ~GEN_MASK;
  localparam int unsigned BI_WAIT_W = 4;

  // The pick trees pair bits level by level
  if (N_TRK != 2 ** TRK_W) begin : g_trk_pow2
    $error("N_TRK must be a power of two");
  end

  // Lowest and highest set bit, over a log-depth prefix OR. The carry of ~vec + 1 gave a
  // 64-deep ripple chain here.
  function automatic logic [N_TRK-1:0] first_set(input logic [N_TRK-1:0] vec);
    logic [N_TRK-1:0] below;
    below = vec << 1;
    for (int unsigned shift = 1; shift < N_TRK; shift *= 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  function automatic logic [N_TRK-1:0] last_set(input logic [N_TRK-1:0] vec);
    logic [N_TRK-1:0] above;
    above = vec >> 1;
    for (int unsigned shift = 1; shift < N_TRK; shift *= 2) begin
      above = above | (above >> shift);
    end
    return vec & ~above;
  endfunction

  // At most one bit set, by a tree of pairs
  function automatic logic at_most_one(input logic [N_TRK-1:0] vec);
    logic [N_TRK-1:0] any;
    logic [N_TRK-1:0] many;
    any  = vec;
    many = '0;
    for (int unsigned level = 0; level < TRK_W; level++) begin
      for (int unsigned i = 0; i < (N_TRK >> (level + 1)); i++) begin
        many[i] = many[2*i] || many[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]  = any[2*i] || any[2*i+1];
      end
    end
    return !many[0];
  endfunction

  // Index of the lowest or highest set bit, by a tree of pairs, for a vector that is not empty.
  // Encoding the picked one-hot afterwards put an OR tree behind the prefix.
  function automatic logic [TRK_W-1:0] lowest_index(input logic [N_TRK-1:0] vec);
    logic [N_TRK-1:0]            any;
    logic [N_TRK-1:0][TRK_W-1:0] idx;
    any = vec;
    idx = '0;
    for (int unsigned level = 0; level < TRK_W; level++) begin
      for (int unsigned i = 0; i < (N_TRK >> (level + 1)); i++) begin
        idx[i] = any[2*i] ? idx[2*i] : (idx[2*i+1] | TRK_W'(1 << level));
        any[i] = any[2*i] || any[2*i+1];
      end
    end
    return idx[0];
  endfunction

  function automatic logic [TRK_W-1:0] highest_index(input logic [N_TRK-1:0] vec);
    logic [N_TRK-1:0]            any;
    logic [N_TRK-1:0][TRK_W-1:0] idx;
    any = vec;
    idx = '0;
    for (int unsigned level = 0; level < TRK_W; level++) begin
      for (int unsigned i = 0; i < (N_TRK >> (level + 1)); i++) begin
        idx[i] = any[2*i+1] ? (idx[2*i+1] | TRK_W'(1 << level)) : idx[2*i];
        any[i] = any[2*i] || any[2*i+1];
      end
    end
    return idx[0];
  endfunction

  logic           [    N_TRK-1:0] held_q;
  logic           [    N_TRK-1:0] held_cb_q;
  logic                           rsp_valid_q;
  shn_rsp_flit_t                  rsp_flit_q;
  logic                           bi_wait_q;
  logic           [BI_WAIT_W-1:0] bi_wait_cnt_q;
  logic                           alloc_valid_q;
  logic           [    N_TRK-1:0] alloc_pick_q;
  logic           [    TRK_W-1:0] alloc_trk_q;
  shn_trk_alloc_t                 alloc_q;
  logic                           alloc_drop_q;
  logic                           alloc_bad_q;
  logic           [          3:0] alloc_code_q;
  logic                           bi_valid_q;
  logic           [    N_TRK-1:0] bi_pick_q;
  logic           [    TRK_W-1:0] bi_trk_q;
  shn_trk_alloc_t                 bi_q;

  // Free trackers. The registered picks are not busy yet, so they are masked here.
  logic           [    N_TRK-1:0] pending;
  logic           [    N_TRK-1:0] avail;
  logic           [    N_TRK-1:0] gen_vec;
  logic           [    N_TRK-1:0] rsv_vec;
  logic           [    N_TRK-1:0] gen_low;
  logic           [    N_TRK-1:0] gen_high;
  logic           [    N_TRK-1:0] rsv_low;
  logic           [    N_TRK-1:0] rsv_high;
  logic                           gen_any;
  logic                           rsv_any;
  logic                           gen_single;
  logic                           rsv_single;
  logic                           rsp_free;

  // Both pick registers are cleared when their slot is empty, so that the valid bits, which
  // also steer the wide output multiplexers, stay off this path
  assign pending = alloc_pick_q | bi_pick_q;
  assign avail = trk_free_i & ~held_q & ~pending;
  assign gen_vec = avail & GEN_MASK;
  assign rsv_vec = avail & RSV_MASK;
  assign gen_low = first_set(gen_vec);
  assign gen_high = last_set(gen_vec);
  assign rsv_low = first_set(rsv_vec);
  assign rsv_high = last_set(rsv_vec);
  assign gen_any = (gen_vec != '0);
  assign rsv_any = (rsv_vec != '0);
  assign gen_single = at_most_one(gen_vec);
  assign rsv_single = at_most_one(rsv_vec);
  assign rsp_free = !rsp_valid_q || rsp_ready_i;

  // Request decode
  shn_req_cls_e             req_cls;
  logic                     req_cb;
  shn_pcrd_e                req_type;
  logic         [N_TRK-1:0] held_pick;
  logic         [N_TRK-1:0] free_pick;

  assign req_cls = shn_classify(req_flit_i.opcode);
  assign req_cb = shn_is_copy_back(req_flit_i.opcode);
  assign req_type = req_cb ? PCRD_COPY_BACK : PCRD_GENERAL;
  // Both held-credit picks are found before the request's type is known, so the head flit's
  // decode only selects between them
  logic [N_TRK-1:0] held_pick_cb;
  logic [N_TRK-1:0] held_pick_gen;
  logic             held_any;
  logic             free_any;
  logic             free_rsv;

  assign held_pick_cb = first_set(held_q & held_cb_q);
  assign held_pick_gen = first_set(held_q & ~held_cb_q);
  assign held_pick = req_cb ? held_pick_cb : held_pick_gen;
  assign held_any = req_cb ? ((held_q & held_cb_q) != '0) : ((held_q & ~held_cb_q) != '0);

  // Copy-backs take a reserved tracker first, then a general one
  assign free_rsv = req_cb && rsv_any;
  assign free_pick = free_rsv ? rsv_low : gen_low;
  assign free_any = free_rsv || gen_any;

  // The tracker that the request takes if it is allocated, and its index, found without the
  // allocation decision
  logic             use_held;
  logic [N_TRK-1:0] cand_pick;
  logic [TRK_W-1:0] held_index;
  logic [TRK_W-1:0] free_index;
  logic [TRK_W-1:0] cand_index;

  assign use_held = !req_flit_i.allow_retry && held_any;
  assign cand_pick = use_held ? held_pick : free_pick;
  assign held_index = req_cb ? lowest_index(held_q & held_cb_q)
                             : lowest_index(held_q & ~held_cb_q);
  assign free_index = free_rsv ? lowest_index(rsv_vec) : lowest_index(gen_vec);
  assign cand_index = use_held ? held_index : free_index;

  // Illegal opcodes, and requests that only a cluster may send when they come from an I/O
  // requester, are dropped without an answer. They still go to the POC queue, without a
  // tracker, so that it records the protocol error.
  logic req_drop_case;

  assign req_drop_case = req_cls == CLS_ILLEGAL || (req_flit_i.src_id >= NID_W'(N_CLUSTER)
      && req_cls inside {CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK});

  // A request at the head that can neither take a tracker nor be counted as a waiter stops
  // the grants, so that the next freed tracker goes to it. Grants would otherwise hold every
  // freed tracker for resent requests that wait behind it in the buffer.
  logic head_stuck;
  logic rt_ins_ready;

  assign head_stuck = req_valid_i && !req_drop_case && (req_flit_i.allow_retry ? !rt_ins_ready
                                                                                : !held_any);

  // A freed tracker goes to a grant before a new request. Grants pick from the top of each pool
  // and requests from the bottom, so the two meet only on the last tracker of a pool. We look
  // for that case from the waiter types alone, to keep the grant choice off the request's path.
  logic rt_wait_gen;
  logic rt_wait_cb;
  logic grant_first;

  always_comb begin
    if (req_cb && rsv_any) begin
      grant_first = rsv_single && rt_wait_cb;
    end else begin
      grant_first = gen_single && (rt_wait_gen || (rt_wait_cb && !rsv_any));
    end
  end

  // The pipeline asks for a back-invalidation tracker only in a cycle in which it searches the
  // hazard CAM for a victim line, and its request comes too late to hold anything back. In such a
  // cycle the back-invalidation gets the top of the general pool (else of the reserved pool),
  // grants wait, and a request that would need that same last tracker waits too.
  logic             bi_possible;
  logic [N_TRK-1:0] bi_pick;
  logic [TRK_W-1:0] bi_index;
  logic             req_yield;

  assign bi_possible = (vcam_valid_i != '0);
  assign bi_pick = gen_any ? gen_high : rsv_high;
  assign bi_index = gen_any ? highest_index(gen_vec) : highest_index(rsv_vec);
  assign req_yield = bi_possible && ((req_cb && rsv_any) ? (!gen_any && rsv_single) : gen_single);

  // A grant is offered whenever a waiter can use a free tracker, which we know from the waiter
  // types without the retry table's choice. It then has the response register, and a request
  // that needs a RetryAck waits a cycle behind it, so that a stream of retried requests cannot
  // keep a freed tracker from its grant.
  logic gen_avail;
  logic cb_avail;
  logic gnt_offer;

  // A back-invalidation that found no tracker stops grants until it gets one
  assign gen_avail = !bi_wait_q && !bi_possible && !head_stuck && gen_any;
  assign cb_avail  = !bi_wait_q && !bi_possible && !head_stuck && (gen_any || rsv_any);
  assign gnt_offer = (rt_wait_gen && gen_avail) || (rt_wait_cb && cb_avail);

  // A request without retry and without a held credit of its type is out of protocol;
  // it waits at the head of the buffer for a free tracker rather than being dropped.
  logic             alloc_open;
  logic             req_alloc;
  logic             req_retry;
  logic             req_drop;
  logic [N_TRK-1:0] req_pick;

  assign alloc_open = !(alloc_valid_q && bi_valid_q);

  always_comb begin
    req_alloc = 1'b0;
    req_retry = 1'b0;
    req_drop  = 1'b0;
    if (req_valid_i && alloc_open && !req_yield) begin
      if (req_drop_case) begin
        req_drop = 1'b1;
      end else if (!req_flit_i.allow_retry) begin
        req_alloc = held_any || free_any;
      end else if (free_any && !bi_wait_q && !(grant_first && rt_ins_ready)) begin
        req_alloc = 1'b1;
      end else if (rsp_free && rt_ins_ready && !gnt_offer) begin
        req_retry = 1'b1;
      end
    end
  end

  assign req_pick = req_alloc ? cand_pick : '0;
  assign req_ready_o = req_alloc || req_retry || req_drop;

  // Credit grant
  logic                  rt_gnt_valid;
  logic      [NID_W-1:0] rt_gnt_src;
  logic      [QOS_W-1:0] rt_gnt_qos;
  shn_pcrd_e             rt_gnt_type;
  logic                  rt_waiting;
  logic                  gnt_fire;
  logic      [N_TRK-1:0] gnt_pick;

  assign gnt_pick = (rt_gnt_type == PCRD_COPY_BACK && rsv_any) ? rsv_high : gen_high;
  // The grant never needs the request's tracker: it takes the top of a pool, and where only one
  // tracker is left, grant_first or head_stuck has kept the request off it
  assign gnt_fire = gnt_offer && rsp_free;

  shn_retry_table u_retry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .starve_thresh_i(cfg_i.starve_thresh),
      .ins_valid_i    (req_retry),
      .ins_src_i      (req_flit_i.src_id),
      .ins_qos_i      (req_flit_i.qos),
      .ins_type_i     (req_type),
      .ins_ready_o    (rt_ins_ready),
      .gen_avail_i    (gen_avail),
      .cb_avail_i     (cb_avail),
      .gnt_valid_o    (rt_gnt_valid),
      .gnt_src_o      (rt_gnt_src),
      .gnt_qos_o      (rt_gnt_qos),
      .gnt_type_o     (rt_gnt_type),
      .gnt_take_i     (gnt_fire),
      .waiting_o      (rt_waiting),
      .wait_gen_o     (rt_wait_gen),
      .wait_cb_o      (rt_wait_cb)
  );

  // Back-invalidation
  logic bi_fire;
  logic alloc_leave;

  // The pipeline searched the hazard CAM for the victim line in this cycle, and the tracker
  // enters the CAM only next cycle. A request that enters the CAM now on that same line would
  // get ahead of the back-invalidation unseen, so the pipeline is told to replay instead. A
  // back-invalidation or flush tracker that enters now is not seen by the search either, and a
  // second one of its line would link behind it as a decided head, so that is refused too.
  // The line compares are prepared without the search valids, which come late from the pipeline
  // and enter the available flag at its last gate.
  logic [1:0] bi_line_hit;
  logic       bi_base;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      bi_line_hit[p] = (alloc_leave && !alloc_drop_q && (alloc_q.req.addr[PA_W-1:LINE_OFS_W] == vcam_line_i[p]))
                    || (bi_valid_q && (bi_q.req.addr[PA_W-1:LINE_OFS_W] == vcam_line_i[p]));
    end
  end

  assign bi_base = gen_any || rsv_any;
  assign bi_avail_o = bi_base && !(vcam_valid_i[0] && bi_line_hit[0]) && !(vcam_valid_i[1] && bi_line_hit[1]);
  assign bi_fire = bi_req_valid_i && bi_avail_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_valid_q <= 1'b0;
      bi_pick_q  <= '0;
      bi_trk_q   <= '0;
    end else begin
      bi_valid_q <= bi_fire;
      bi_pick_q  <= bi_fire ? bi_pick : '0;
      if (bi_req_valid_i) begin
        bi_trk_q <= bi_index;
      end
    end
  end

  // Payload needs no reset. It loads on the request alone, to keep the clash compare off the
  // enables, and is read only while bi_valid_q is set.
  always_ff @(posedge clk_i) begin
    if (bi_req_valid_i) begin
      bi_q <= bi_req_i;
    end
  end

  // Registered allocation. A back-invalidation goes first and the request waits a cycle.
  logic alloc_load;
  logic atomic_bad;

  assign atomic_bad = req_alloc && req_cls == CLS_ATOMIC && !shn_atomic_legal(
      req_flit_i.opcode, req_flit_i.atomic_op, req_flit_i.size, req_flit_i.addr[LINE_OFS_W-1:0]
  );

  assign alloc_leave = alloc_valid_q && !bi_valid_q;
  assign alloc_load  = req_alloc || req_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_drop_q  <= 1'b0;
      alloc_bad_q   <= 1'b0;
      alloc_code_q  <= '0;
    end else if (alloc_load) begin
      alloc_valid_q <= 1'b1;
      alloc_drop_q  <= req_drop;
      alloc_bad_q   <= atomic_bad;
      alloc_code_q  <= atomic_bad ? 4'd6 : (req_cls == CLS_ILLEGAL) ? 4'd1 : 4'd4;
    end else if (alloc_leave) begin
      alloc_valid_q <= 1'b0;
    end
  end

  // The wide registers load whenever the slot is open and a request is at the head, so that the
  // late allocation decision drives no enables. They are read only while alloc_valid_q is set,
  // which needs the decision. The pick is cleared with the slot, for the pending mask.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pick_q <= '0;
      alloc_trk_q  <= '0;
    end else if (alloc_open) begin
      alloc_pick_q <= req_pick;
      if (req_valid_i) begin
        alloc_trk_q <= req_drop_case ? '0 : cand_index;
      end
    end
  end

  // Payload needs no reset
  always_ff @(posedge clk_i) begin
    if (alloc_open && req_valid_i) begin
      alloc_q             <= bi_req_i;
      alloc_q.kind        <= TRK_REQ;
      alloc_q.cls         <= req_drop_case ? CLS_ILLEGAL : req_cls;
      alloc_q.req         <= req_flit_i;
      alloc_q.bi_presence <= '0;
      alloc_q.bi_unique   <= 1'b0;
    end
  end

  // The line and tracker of the allocation are registered once more, already selected, because
  // they feed the hazard CAM's compare against every tracker. Behind bi_valid_q they waited for the
  // buffer tree of the whole payload select. Each copy loads what the select will show in the next
  // cycle, and it is read only while alloc_valid_o is set.
  logic [LINE_W-1:0] alloc_line_next;
  logic [ TRK_W-1:0] alloc_trk_next;
  logic [LINE_W-1:0] out_line_q;
  logic [ TRK_W-1:0] out_trk_q;

  always_comb begin
    alloc_line_next = alloc_q.req.addr[PA_W-1:LINE_OFS_W];
    alloc_trk_next  = alloc_trk_q;
    if (alloc_open && req_valid_i) begin
      alloc_line_next = req_flit_i.addr[PA_W-1:LINE_OFS_W];
      alloc_trk_next  = req_drop_case ? '0 : cand_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_trk_q <= '0;
    end else begin
      out_trk_q <= bi_fire ? bi_index : alloc_trk_next;
    end
  end

  always_ff @(posedge clk_i) begin
    out_line_q <= bi_fire ? bi_req_i.req.addr[PA_W-1:LINE_OFS_W] : alloc_line_next;
  end

  // Allocation to the POC queue
  always_comb begin
    alloc_o = bi_valid_q ? bi_q : alloc_q;
    alloc_o.req.addr[PA_W-1:LINE_OFS_W] = out_line_q;
  end

  assign alloc_valid_o = bi_valid_q || alloc_valid_q;
  assign alloc_trk_o   = out_trk_q;

  // Held trackers
  logic [N_TRK-1:0] held_d;
  logic [N_TRK-1:0] held_cb_d;

  always_comb begin
    held_d    = held_q;
    held_cb_d = held_cb_q;
    if (gnt_fire) begin
      held_d = held_d | gnt_pick;
      if (rt_gnt_type == PCRD_COPY_BACK) begin
        held_cb_d = held_cb_d | gnt_pick;
      end else begin
        held_cb_d = held_cb_d & ~gnt_pick;
      end
    end
    if (req_alloc) begin
      held_d = held_d & ~req_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_cb_q <= '0;
    end else begin
      held_q <= held_d;
      held_cb_q <= held_cb_d;
    end
  end

  // Back-invalidation wait, dropped if the pipeline stops asking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_wait_q     <= 1'b0;
      bi_wait_cnt_q <= '0;
    end else if (bi_req_valid_i) begin
      bi_wait_q     <= !bi_fire;
      bi_wait_cnt_q <= '0;
    end else if (bi_wait_q) begin
      bi_wait_cnt_q <= bi_wait_cnt_q + 1'b1;
      if (bi_wait_cnt_q == '1) begin
        bi_wait_q <= 1'b0;
      end
    end
  end

  // RetryAck and PCrdGrant
  shn_rsp_flit_t rsp_next;

  always_comb begin
    rsp_next = '0;
    rsp_next.src_id = node_id_i;
    if (gnt_fire) begin
      rsp_next.qos       = rt_gnt_qos;
      rsp_next.tgt_id    = rt_gnt_src;
      rsp_next.opcode    = RSP_PCRD_GRANT;
      rsp_next.pcrd_type = rt_gnt_type;
    end else begin
      rsp_next.qos       = req_flit_i.qos;
      rsp_next.tgt_id    = req_flit_i.src_id;
      rsp_next.txn_id    = req_flit_i.txn_id;
      rsp_next.opcode    = RSP_RETRY_ACK;
      rsp_next.pcrd_type = req_type;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_flit_q  <= '0;
    end else if (gnt_fire || req_retry) begin
      rsp_valid_q <= 1'b1;
      rsp_flit_q  <= rsp_next;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_flit_o  = rsp_flit_q;

  // Events, counted when the tracker reaches the POC queue. The PCrdGrant event leaves a
  // register a cycle after the grant, because the grant starts at req_flit_i and rsp_ready_i and
  // ran from port to port.
  logic evt_pcrd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_pcrd_q <= 1'b0;
    end else begin
      evt_pcrd_q <= gnt_fire;
    end
  end

  assign evt_retry_o = req_retry;
  assign evt_pcrd_o  = evt_pcrd_q;
  assign evt_alloc_o = bi_valid_q || (alloc_leave && !alloc_drop_q);

  // Protocol error of a dropped request: 1 for an illegal opcode, 4 for a cluster-only request
  // from an I/O requester. It follows the drop's cycle at the POC queue, in step with the POC
  // queue's own report. An illegal atomic (6) is reported when it takes its tracker, since it is
  // answered, not dropped.
  logic       err_valid_q;
  logic [3:0] err_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_code_q  <= '0;
    end else begin
      err_valid_q <= alloc_leave && (alloc_drop_q || alloc_bad_q);
      err_code_q  <= alloc_code_q;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;

  assign busy_o = rsp_valid_q || rt_waiting || (held_q != '0) || bi_wait_q || alloc_valid_q
      || bi_valid_q
      || err_valid_q || evt_pcrd_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.dmt_en, cfg_i.dct_en, cfg_i.instr_alloc_en, cfg_i.scrub_en,
                        cfg_i.scrub_interval, cfg_i.cg_hold, cfg_i.flush_min_rate,
                        cfg_i.bw_window, cfg_i.waygrp_off_req, cfg_i.pwr_up_delay, cfg_i.mem_map};

  // Checks
  logic [LINE_W-1:0] shown_line;

  assign shown_line = bi_valid_q ? bi_q.req.addr[PA_W-1:LINE_OFS_W] : alloc_q.req.addr[PA_W-1:LINE_OFS_W];

  `SHN_ASSERT_HANDSHAKE(a_ing_rsp_hold, rsp_valid_o, rsp_ready_i, rsp_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_ing_req_hold, req_valid_i, req_ready_o, req_flit_i, clk_i, rst_ni)
  `SHN_ASSERT(
      a_ing_alloc_free,
      alloc_valid_o && !(alloc_leave && alloc_drop_q) |-> trk_free_i[alloc_trk_o] && !held_q[alloc_trk_o],
      clk_i, rst_ni)
  `SHN_ASSERT(a_ing_pending_free,
              alloc_valid_q && !alloc_drop_q |-> trk_free_i[alloc_trk_q] && $onehot(alloc_pick_q),
              clk_i, rst_ni)
  `SHN_ASSERT(a_ing_alloc_busy_next,
              alloc_valid_o && !(alloc_leave && alloc_drop_q) |=> !trk_free_i[$past(alloc_trk_o)],
              clk_i, rst_ni)
  `SHN_ASSERT(a_ing_cand_index, req_alloc |-> req_pick[cand_index], clk_i, rst_ni)
  `SHN_ASSERT(a_ing_pick_not_pending,
              req_alloc |-> (req_pick & pending) == '0 && $onehot(req_pick), clk_i, rst_ni)
  `SHN_ASSERT(a_ing_held_free, (held_q & ~trk_free_i) == '0, clk_i, rst_ni)
  `SHN_ASSERT(
      a_ing_bi_first,
      bi_req_valid_i && bi_avail_o |=> alloc_valid_o && alloc_o.kind inside {TRK_BACK_INV, TRK_FLUSH},
      clk_i, rst_ni)
  `SHN_ASSERT(a_ing_read_general, req_alloc && !req_cb |-> (req_pick & RSV_MASK) == '0, clk_i,
              rst_ni)
  `SHN_ASSERT(a_ing_gnt_holds, gnt_fire |-> $onehot(gnt_pick) && (gnt_pick & req_pick) == '0,
              clk_i, rst_ni)
  `SHN_ASSERT(a_ing_load_free, alloc_load |-> !alloc_valid_q || alloc_leave, clk_i, rst_ni)
  `SHN_ASSERT(a_ing_gnt_offer, gnt_offer == rt_gnt_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_ing_bi_searched, bi_req_valid_i |-> bi_possible, clk_i, rst_ni)
  `SHN_ASSERT(
      a_ing_bi_apart,
      bi_fire |-> $onehot(bi_pick)
      && (bi_pick & (req_pick | pending)) == '0 && !(gnt_fire && (bi_pick & gnt_pick) != '0),
      clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_ing_retry_and_alloc, req_alloc && req_retry, clk_i, rst_ni)
  `SHN_ASSERT(a_ing_out_trk, alloc_valid_o |-> out_trk_q == (bi_valid_q ? bi_trk_q : alloc_trk_q),
              clk_i, rst_ni)
  `SHN_ASSERT(a_ing_out_line, alloc_valid_o |-> out_line_q == shown_line, clk_i, rst_ni)

endmodule
