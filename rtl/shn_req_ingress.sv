// Request ingress: decodes the request at the head of the REQ buffer and gives it a
// tracker in the same cycle, or a RetryAck when none of its type is free. Freed
// trackers are held for PCrdGrants chosen by the retry table; a request sent with a
// granted credit takes a held tracker of its type. Back-invalidations from the
// pipeline take a free tracker ahead of any grant or request.
module shn_req_ingress
  import shn_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  shn_cfg_t                   cfg_i,
    input  logic           [NID_W-1:0] node_id_i,
    input  logic                       req_valid_i,
    input  shn_req_flit_t              req_flit_i,
    output logic                       req_ready_o,
    input  logic           [N_TRK-1:0] trk_free_i,
    output logic                       alloc_valid_o,
    output logic           [TRK_W-1:0] alloc_trk_o,
    output shn_trk_alloc_t             alloc_o,
    input  logic                       bi_req_valid_i,
    input  shn_trk_alloc_t             bi_req_i,
    output logic                       bi_avail_o,
    output logic                       rsp_valid_o,
    output shn_rsp_flit_t              rsp_flit_o,
    input  logic                       rsp_ready_i,
    output logic                       evt_retry_o,
    output logic                       evt_pcrd_o,
    output logic                       evt_alloc_o,
    output logic                       err_valid_o,
    output logic           [      3:0] err_code_o,
    output logic                       busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned N_GEN_TRK = N_TRK - N_RSV_TRK;
  localparam logic [N_TRK-1:0] GEN_MASK = {{N_RSV_TRK{1'b0}}, {N_GEN_TRK{1'b1}}};
  localparam logic [N_TRK-1:0] RSV_MASK = ~GEN_MASK;
  localparam int unsigned BI_WAIT_W = 4;

  function automatic logic [N_TRK-1:0] first_set(input logic [N_TRK-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic logic [TRK_W-1:0] index_of(input logic [N_TRK-1:0] onehot);
    logic [TRK_W-1:0] idx;
    idx = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (onehot[t]) begin
        idx = TRK_W'(t);
      end
    end
    return idx;
  endfunction

  // Copy-backs take a reserved tracker first, then a general one
  function automatic logic [N_TRK-1:0] pick_copy_back(input logic [N_TRK-1:0] vec);
    return ((vec & RSV_MASK) != '0) ? first_set(vec & RSV_MASK) : first_set(vec & GEN_MASK);
  endfunction

  logic          [    N_TRK-1:0] held_q;
  logic          [    N_TRK-1:0] held_cb_q;
  logic                          rsp_valid_q;
  shn_rsp_flit_t                 rsp_flit_q;
  logic                          bi_wait_q;
  logic          [BI_WAIT_W-1:0] bi_wait_cnt_q;

  logic          [    N_TRK-1:0] avail;
  logic          [    N_TRK-1:0] avail_after_bi;
  logic          [    N_TRK-1:0] avail_after_gnt;
  logic                          rsp_free;

  assign avail = trk_free_i & ~held_q;
  assign rsp_free = !rsp_valid_q || rsp_ready_i;

  // Back-invalidation
  logic             bi_fire;
  logic [N_TRK-1:0] bi_pick;

  assign bi_avail_o = (avail != '0);
  assign bi_fire = bi_req_valid_i && bi_avail_o;
  assign bi_pick = ((avail & GEN_MASK) != '0) ? first_set(avail & GEN_MASK) : first_set(avail);
  assign avail_after_bi = bi_fire ? (avail & ~bi_pick) : avail;

  // Request decode
  shn_req_cls_e             req_cls;
  logic                     req_cb;
  shn_pcrd_e                req_type;
  logic         [N_TRK-1:0] held_pick;
  logic         [N_TRK-1:0] free_pick;
  logic                     req_alloc;
  logic                     req_retry;
  logic         [N_TRK-1:0] req_pick;

  assign req_cls = shn_classify(req_flit_i.opcode);
  assign req_cb = shn_is_copy_back(req_flit_i.opcode);
  assign req_type = req_cb ? PCRD_COPY_BACK : PCRD_GENERAL;
  assign held_pick = first_set(held_q & (req_cb ? held_cb_q : ~held_cb_q));

  // Illegal opcodes, and requests that only a cluster may send when they come from an I/O
  // requester, are dropped without an answer. They still go to the POC queue, without a
  // tracker, so that it records the protocol error.
  logic req_drop_case;
  logic req_drop;

  assign req_drop_case = req_cls == CLS_ILLEGAL || (req_flit_i.src_id >= NID_W'(N_CLUSTER)
      && req_cls inside {CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK});

  // A request at the head that can neither take a tracker nor be counted as a waiter stops
  // the grants, so that the next freed tracker goes to it. Grants would otherwise hold every
  // freed tracker for resent requests that wait behind it in the buffer.
  logic head_stuck;
  logic rt_ins_ready;

  assign head_stuck = req_valid_i && !req_drop_case && (req_flit_i.allow_retry ? !rt_ins_ready
                                                                                : held_pick == '0);

  // Credit grant
  logic                  rt_gnt_valid;
  logic      [NID_W-1:0] rt_gnt_src;
  logic      [QOS_W-1:0] rt_gnt_qos;
  shn_pcrd_e             rt_gnt_type;
  logic                  rt_waiting;
  logic                  gnt_fire;
  logic      [N_TRK-1:0] gnt_pick;
  logic                  gen_avail;
  logic                  cb_avail;

  // A back-invalidation that found no tracker stops grants until it gets one
  assign gen_avail = !bi_wait_q && !head_stuck && ((avail_after_bi & GEN_MASK) != '0);
  assign cb_avail  = !bi_wait_q && !head_stuck && (avail_after_bi != '0);
  assign gnt_fire  = rt_gnt_valid && rsp_free;

  always_comb begin
    if (rt_gnt_type == PCRD_COPY_BACK) begin
      gnt_pick = pick_copy_back(avail_after_bi);
    end else begin
      gnt_pick = first_set(avail_after_bi & GEN_MASK);
    end
  end

  assign avail_after_gnt = gnt_fire ? (avail_after_bi & ~gnt_pick) : avail_after_bi;

  always_comb begin
    if (req_cb) begin
      free_pick = pick_copy_back(avail_after_gnt);
    end else begin
      free_pick = first_set(avail_after_gnt & GEN_MASK);
    end
  end

  // A request without retry and without a held credit of its type is out of protocol;
  // it waits at the head of the buffer for a free tracker rather than being dropped.
  always_comb begin
    req_alloc = 1'b0;
    req_retry = 1'b0;
    req_drop  = 1'b0;
    req_pick  = '0;
    if (req_valid_i && !bi_fire) begin
      if (req_drop_case) begin
        req_drop = 1'b1;
      end else if (!req_flit_i.allow_retry) begin
        if (held_pick != '0) begin
          req_alloc = 1'b1;
          req_pick  = held_pick;
        end else if (free_pick != '0) begin
          req_alloc = 1'b1;
          req_pick  = free_pick;
        end
      end else if (free_pick != '0 && !bi_wait_q) begin
        req_alloc = 1'b1;
        req_pick  = free_pick;
      end else if (rsp_free && !gnt_fire && rt_ins_ready) begin
        req_retry = 1'b1;
      end
    end
  end

  assign req_ready_o = req_alloc || req_retry || req_drop;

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
      .waiting_o      (rt_waiting)
  );

  // Tracker allocation
  always_comb begin
    alloc_valid_o = bi_fire || req_alloc || req_drop;
    alloc_trk_o   = index_of(bi_fire ? bi_pick : req_pick);
    alloc_o       = bi_req_i;
    if (!bi_fire) begin
      alloc_o.kind        = TRK_REQ;
      alloc_o.cls         = req_drop ? CLS_ILLEGAL : req_cls;
      alloc_o.req         = req_flit_i;
      alloc_o.bi_presence = '0;
      alloc_o.bi_unique   = 1'b0;
    end
  end

  // Held trackers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      held_cb_q <= '0;
    end else begin
      if (gnt_fire) begin
        held_q <= (held_q | gnt_pick) & ~(req_alloc ? req_pick : '0);
        held_cb_q <= (rt_gnt_type == PCRD_COPY_BACK) ? (held_cb_q | gnt_pick) : (held_cb_q & ~gnt_pick);
      end else if (req_alloc) begin
        held_q <= held_q & ~req_pick;
      end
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

  assign evt_retry_o = req_retry;
  assign evt_pcrd_o  = gnt_fire;
  assign evt_alloc_o = bi_fire || req_alloc;
  // Protocol error of a dropped request: 1 for an illegal opcode, 4 for a cluster-only request
  // from an I/O requester. It is held one cycle, in step with the POC queue's own report. An
  // illegal atomic (6) is reported when it takes its tracker, since it is answered, not dropped.
  logic       err_valid_q;
  logic [3:0] err_code_q;
  logic       atomic_bad;

  assign atomic_bad = req_alloc && req_cls == CLS_ATOMIC && !shn_atomic_legal(
      req_flit_i.opcode, req_flit_i.atomic_op, req_flit_i.size, req_flit_i.addr[LINE_OFS_W-1:0]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_code_q  <= '0;
    end else begin
      err_valid_q <= req_drop || atomic_bad;
      err_code_q  <= atomic_bad ? 4'd6 : (req_cls == CLS_ILLEGAL) ? 4'd1 : 4'd4;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;

  assign busy_o = rsp_valid_q || rt_waiting || (held_q != '0) || bi_wait_q || err_valid_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.dmt_en, cfg_i.dct_en, cfg_i.instr_alloc_en, cfg_i.scrub_en,
                        cfg_i.scrub_interval, cfg_i.cg_hold, cfg_i.flush_min_rate,
                        cfg_i.bw_window, cfg_i.waygrp_off_req, cfg_i.pwr_up_delay, cfg_i.mem_map};

  // Checks
  `SHN_ASSERT_HANDSHAKE(a_ing_rsp_hold, rsp_valid_o, rsp_ready_i, rsp_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_ing_req_hold, req_valid_i, req_ready_o, req_flit_i, clk_i, rst_ni)
  `SHN_ASSERT(a_ing_alloc_free, alloc_valid_o && !req_drop |-> trk_free_i[alloc_trk_o], clk_i,
              rst_ni)
  `SHN_ASSERT(a_ing_alloc_not_held,
              bi_fire || (req_alloc && req_pick != held_pick) |-> !held_q[alloc_trk_o], clk_i,
              rst_ni)
  `SHN_ASSERT(a_ing_held_free, (held_q & ~trk_free_i) == '0, clk_i, rst_ni)
  `SHN_ASSERT(
      a_ing_bi_first,
      bi_req_valid_i && bi_avail_o |-> alloc_valid_o && alloc_o.kind inside {TRK_BACK_INV, TRK_FLUSH},
      clk_i, rst_ni)
  `SHN_ASSERT(a_ing_read_general, req_alloc && !req_cb |-> alloc_trk_o < TRK_W'(N_GEN_TRK), clk_i,
              rst_ni)
  `SHN_ASSERT(a_ing_gnt_holds, gnt_fire |-> $onehot(gnt_pick) && (gnt_pick & req_pick) == '0,
              clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_ing_retry_and_alloc, req_alloc && req_retry, clk_i, rst_ni)

endmodule
