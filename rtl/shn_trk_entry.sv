// One tracker of the POC queue. Its state is a set of pending actions (line buffer, pipeline
// pass, snoop, memory, data-array and response commands) and of waits for the completions those
// actions bring back. The deciding pass result sets the first actions, every completion sets the
// next ones, and a class-specific step runs once the snoops and the write data are in. The
// tracker retires when nothing is pending or awaited, which also hands its line to the next
// tracker. We work out the next state in four stages (pass results, completions, later steps,
// placement), each of which can override the one before.
module shn_trk_entry
  import shn_pkg::*;
  import shn_trk_pkg::*;
#(
    parameter int unsigned IDX = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Allocation
    input  logic                        alloc_i,
    input  shn_trk_alloc_t              alloc_data_i,
    input  logic                        head_i,
    // Pipeline
    input  logic                        pass_gnt_i,
    input  logic                        pass_held_i,
    input  logic                        res_valid_i,
    input  shn_pass_res_t               res_i,
    input  logic                        wbq_release_i,
    // Command grants
    input  logic                        lb_gnt_i,
    input  logic           [  LB_W-1:0] lb_idx_i,
    input  logic           [  LB_W-1:0] lb_pair_idx_i,
    input  logic                        lb_free_gnt_i,
    input  logic                        alt_free_gnt_i,
    input  logic                        snp_gnt_i,
    input  logic                        mem_gnt_i,
    input  logic                        da_gnt_i,
    input  logic                        rsp_gnt_i,
    // Completions, already checked against the waits below
    input  logic                        snp_done_valid_i,
    input  shn_snp_done_t               snp_done_i,
    input  logic                        mem_done_valid_i,
    input  shn_mem_done_t               mem_done_i,
    input  logic                        da_done_valid_i,
    input  shn_da_done_t                da_done_i,
    input  logic           [       2:0] ev_valid_i,
    input  shn_trk_ev_t    [       2:0] ev_i,
    input  logic                        alu_gnt_i,
    input  logic                        alu_done_valid_i,
    input  shn_atom_done_t              alu_done_i,
    // State seen by the queue
    output logic                        busy_o,
    output logic                        retire_o,
    output logic           [LINE_W-1:0] line_o,
    output shn_trk_lock_t               lock_o,
    output logic                        lb_valid_o,
    output logic           [  LB_W-1:0] lb_o,
    output logic           [  LB_W-1:0] wdata_lb_o,
    output logic                        lb_merge_o,
    // Requests
    output logic                        pass_req_o,
    output shn_pass_req_t               pass_o,
    output logic                        lb_req_o,
    output logic                        lb_pair_o,
    output logic                        lb_free_req_o,
    output logic                        alt_free_req_o,
    output logic           [  LB_W-1:0] alt_lb_o,
    output logic                        snp_req_o,
    output shn_snp_cmd_t                snp_cmd_o,
    output logic                        mem_req_o,
    output shn_mem_cmd_t                mem_cmd_o,
    output logic                        da_req_o,
    output shn_da_cmd_t                 da_cmd_o,
    output logic                        rsp_req_o,
    output shn_rsp_cmd_t                rsp_cmd_o,
    output logic                        alu_req_o,
    output shn_atom_cmd_t               alu_cmd_o,
    // Completions this tracker accepts now
    output logic                        exp_res_o,
    output logic                        exp_snp_o,
    output logic                        exp_mem_o,
    output shn_mem_kind_e               exp_mem_kind_o,
    output logic                        exp_da_o,
    output logic                        exp_ack_o,
    output logic                        exp_wdata_o,
    output logic                        exp_rsp_o,
    output logic                        exp_alu_o
);

  `include "shn_assert.svh"

  shn_trk_state_t q;
  shn_trk_state_t d;
  logic           idle;
  logic           lb_return;
  logic           alt_return;

  assign idle = !(q.pass_want || q.pass_fly || q.wbq_wait || q.lb_need || q.lb_valid || q.lb_free
      || q.snp_pend || q.mem_pend || q.da_pend || q.rsp_pend || q.snp_wait || q.mem_wait
      || q.da_wait || q.rsp_wait || q.ack_wait || q.wdata_wait || q.place_want
      || q.old_line_want || q.alt_need || q.alt_valid || q.atom_pend || q.atom_wait
      || q.atom_line || q.atom_data || q.stash_build);

  // Request kinds
  logic          is_req;
  logic          is_copy_back;
  logic          is_write;
  logic          is_cmo;
  logic          is_flush;
  logic          is_atomic;
  logic          is_stash;
  logic          atomic_store;
  logic          partial;
  logic          implied_dirty;
  logic          full_copy_back;
  logic          lb_first;
  logic          ack_expected;
  logic          rsp_needs_lb;
  shn_req_cls_e  served_cls;

  assign is_req = q.info.kind == TRK_REQ;
  assign served_cls = shn_served_cls(q.info.cls, q.info.req.src_id);
  assign is_copy_back = is_req && q.info.cls == CLS_COPY_BACK;
  assign is_write = is_req && q.info.cls inside {CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP} && !is_stash;
  // A stashing write without a valid cluster target is a plain WriteUnique
  assign is_stash = is_req && q.info.req.stash_valid && (q.info.req.stash_nid < NID_W'(N_CLUSTER))
      && (q.info.req.opcode inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH});
  assign is_cmo = is_req && q.info.cls == CLS_CMO;
  assign is_flush = q.info.kind == TRK_FLUSH;
  assign is_atomic = is_req && q.info.cls == CLS_ATOMIC;
  assign atomic_store = q.info.req.opcode == REQ_ATOMIC_STORE;
  assign partial = q.info.req.opcode inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_PTL,
      REQ_WRITE_BACK_PTL, REQ_WRITE_UNIQUE_PTL_STASH};
  assign implied_dirty = q.info.req.opcode != REQ_WRITE_EVICT_FULL;
  assign full_copy_back = q.info.req.opcode != REQ_WRITE_BACK_PTL;

  // Copy-backs, writes, CMOs and flushes hold a line buffer before their first pass, so the
  // pass can take a write-back queue entry and does not replay for want of one
  assign lb_first = is_copy_back || is_write || is_cmo || is_flush || is_atomic || is_stash;

  // CompAck follows every CompData and the Comp of CleanUnique and MakeUnique, nothing else
  assign ack_expected = is_req && (q.info.cls inside {CLS_READ, CLS_READ_ONCE, CLS_READ_NOSNP,
      CLS_READ_UNIQUE, CLS_DATALESS} || (q.info.cls == CLS_ATOMIC
      && q.info.req.opcode != REQ_ATOMIC_STORE));
  assign rsp_needs_lb = q.rsp_kind inside {RC_COMP_DATA_LB, RC_COMP_DBID, RC_DBID};

  shn_trk_kind_t kind;

  assign kind = '{
      copy_back: is_copy_back,
      write: is_write,
      cmo: is_cmo,
      flush: is_flush,
      atomic: is_atomic,
      stash: is_stash,
      atomic_store: atomic_store,
      partial: partial,
      implied_dirty: implied_dirty,
      full_copy_back: full_copy_back,
      ack_expected: ack_expected,
      back_inv: q.info.kind == TRK_BACK_INV
  };

  // Next state, built by the stages in order. A later stage overrides what an earlier one set.
  shn_trk_state_t plan_state;
  shn_trk_step_t  plan_step;
  shn_trk_state_t done_state;
  shn_trk_step_t  done_step;
  shn_trk_state_t steps_state;
  shn_trk_step_t  steps_step;
  shn_trk_state_t place_state;

  shn_trk_plan u_plan (
      .state_q_i     (q),
      .kind_i        (kind),
      .pass_gnt_i    (pass_gnt_i),
      .wbq_release_i (wbq_release_i),
      .lb_gnt_i      (lb_gnt_i),
      .lb_idx_i      (lb_idx_i),
      .lb_pair_idx_i (lb_pair_idx_i),
      .lb_free_gnt_i (lb_free_gnt_i),
      .alt_free_gnt_i(alt_free_gnt_i),
      .snp_gnt_i     (snp_gnt_i),
      .mem_gnt_i     (mem_gnt_i),
      .da_gnt_i      (da_gnt_i),
      .rsp_gnt_i     (rsp_gnt_i),
      .res_valid_i   (res_valid_i),
      .res_i         (res_i),
      .state_o       (plan_state),
      .step_o        (plan_step)
  );

  shn_trk_done u_done (
      .state_q_i       (q),
      .kind_i          (kind),
      .state_i         (plan_state),
      .step_i          (plan_step),
      .snp_done_valid_i(snp_done_valid_i),
      .snp_done_i      (snp_done_i),
      .mem_done_valid_i(mem_done_valid_i),
      .mem_done_i      (mem_done_i),
      .da_done_valid_i (da_done_valid_i),
      .ack_valid_i     (ev_valid_i[0]),
      .wdata_valid_i   (ev_valid_i[1]),
      .wdata_ev_i      (ev_i[1]),
      .state_o         (done_state),
      .step_o          (done_step)
  );

  shn_trk_steps u_steps (
      .state_q_i       (q),
      .kind_i          (kind),
      .state_i         (done_state),
      .step_i          (done_step),
      .rsp_done_valid_i(ev_valid_i[2]),
      .alu_gnt_i       (alu_gnt_i),
      .alu_done_valid_i(alu_done_valid_i),
      .alu_done_i      (alu_done_i),
      .state_o         (steps_state),
      .step_o          (steps_step)
  );

  shn_trk_place u_place (
      .state_q_i(q),
      .state_i  (steps_state),
      .step_i   (steps_step),
      .state_o  (place_state)
  );

  always_comb begin
    d = place_state;

    // A head displaced by a back-invalidation gives its buffer back while it sleeps and takes a
    // new one once it heads the line again. It has decided nothing, so the buffer is empty, and
    // keeping it could leave none for the back-invalidations. A pass in the issue register or
    // the pipeline still names the buffer, so the buffer goes only after that pass has replayed.
    // An atomic gives back both of its buffers. Either one may go first, and if the tracker heads
    // the line again before the other has gone, that one goes too, so that the two are taken
    // again as a pair.
    //
    // A deciding pass that replays gives its buffers back in the same way, and the tracker takes
    // them again before it asks for its next pass. The pass may have replayed on another
    // tracker's line or ways, or on a free tracker for a back-invalidation, and that tracker may
    // itself wait for a buffer. The buffers are empty, because data comes only after a deciding
    // pass. A completing pass has data in its buffers and keeps them.
    if (lb_free_gnt_i && (q.pass_want || q.wbq_wait)) begin
      d.lb_need = 1'b1;
    end
    if (alt_free_gnt_i && q.alt_return) begin
      d.alt_need = 1'b1;
    end
    if (res_valid_i && res_i.replay != RPL_NONE && q.pass_kind != PASS_COMPLETE
        && (d.lb_valid || d.alt_valid)) begin
      d.rpl_return = 1'b1;
    end
    lb_return = (!head_i || d.alt_need || d.rpl_return) && !pass_held_i && !d.pass_fly
        && d.lb_valid;
    alt_return = (!head_i || d.lb_need || d.rpl_return) && !pass_held_i && !d.pass_fly
        && d.alt_valid && (d.pass_want || d.wbq_wait) && d.pass_kind != PASS_COMPLETE;
    d.alt_return = alt_return;
    if (!d.lb_valid && !d.alt_valid) begin
      d.rpl_return = 1'b0;
    end

    // A line buffer that nothing will use again is freed. An instruction fill keeps its buffer
    // until its response is out, because only then does it write the data or just the victim.
    d.lb_free = lb_return || (d.lb_valid && !(d.pass_want || d.pass_fly || d.wbq_wait || d.snp_pend
        || d.snp_wait || ((d.mem_pend || d.mem_wait) && d.mem_kind != MEM_READ_DMT)
        || ((d.da_pend || d.da_wait) && d.da_op != DA_READ_OUT)
        || ((d.rsp_pend || d.rsp_wait) && d.rsp_kind inside {RC_COMP_DATA_LB, RC_COMP_DBID, RC_DBID})
        || d.wdata_wait || d.place_want || d.old_line_want || d.atom_line || d.atom_data
        || d.atom_pend || d.atom_wait || d.stash_build
        || (d.fill && (served_cls == CLS_READ) && (d.mem_pend || d.mem_wait || d.rsp_pend || d.rsp_wait))));

    // Retire, and allocation of the free tracker
    if (retire_o) begin
      d = '0;
    end
    if (alloc_i) begin
      d = '0;
      d.busy = 1'b1;
      d.info = alloc_data_i;
      if (alloc_data_i.kind == TRK_BACK_INV) begin
        d.lb_need = 1'b1;
        d.snp_pend = 1'b1;
        d.snp_op = SNP_CLEAN_INVALID;
        d.snp_targets = alloc_data_i.bi_presence;
      end else begin
        d.pass_want = 1'b1;
        d.pass_kind = PASS_FIRST;
        d.lb_need = alloc_data_i.kind == TRK_FLUSH || (alloc_data_i.kind == TRK_REQ
            && alloc_data_i.cls inside {CLS_COPY_BACK, CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP, CLS_CMO,
                                        CLS_ATOMIC});
        d.alt_need = alloc_data_i.kind == TRK_REQ && alloc_data_i.cls == CLS_ATOMIC
            && shn_atomic_legal(alloc_data_i.req.opcode, alloc_data_i.req.atomic_op,
                                alloc_data_i.req.size, alloc_data_i.req.addr[LINE_OFS_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q <= '0;
    end else begin
      q <= d;
    end
  end

  // Outputs
  assign busy_o = q.busy;
  assign retire_o = q.busy && idle;
  assign line_o = q.info.req.addr[PA_W-1:LINE_OFS_W];
  assign lock_o = q.lock;
  assign lb_valid_o = q.lb_valid;
  assign lb_o = q.lb;
  assign wdata_lb_o = q.alt_valid ? q.alt : q.lb;
  assign lb_merge_o = q.lb_valid && q.read_merge;

  // A pass that will need a line buffer waits for it. A legal atomic asks for its two buffers
  // as one pair, and only while it holds neither. It also asks for no pass while it offers its
  // operand's buffer back, because a grant of that offer would leave the pass without it.
  // A memory write hands the line buffer to the write-back queue and clears the data facts that
  // a completing pass decides on. So the write waits while the tracker wants a pass (also while
  // the pass waits in the issue register) or has one in flight, and no pass is asked for while a
  // write runs.
  logic lb_write;

  assign lb_write = q.mem_kind inside {MEM_WRITE, MEM_WRITE_PTL};

  assign pass_req_o = q.busy && head_i && q.pass_want && !q.lb_need && !q.alt_need
      && !q.alt_return && !q.rpl_return && !(q.mem_wait && lb_write);
  assign lb_req_o = q.busy && head_i && q.lb_need && !q.lb_valid && !q.alt_valid;
  assign lb_pair_o = q.alt_need;
  assign lb_free_req_o = q.busy && q.lb_free && q.lb_valid;
  assign alt_free_req_o = q.busy && (q.alt_free || q.alt_return) && q.alt_valid;
  assign alt_lb_o = q.alt;
  assign snp_req_o = q.busy && head_i && q.snp_pend && q.lb_valid;
  assign mem_req_o = q.busy && q.mem_pend && (q.mem_kind == MEM_READ_DMT || q.lb_valid)
      && !(lb_write && (q.pass_want || q.pass_fly));
  assign da_req_o = q.busy && q.da_pend && (q.da_op == DA_READ_OUT || q.lb_valid);
  assign rsp_req_o = q.busy && q.rsp_pend && (!rsp_needs_lb || q.lb_valid);

  assign exp_res_o = q.busy && q.pass_fly;
  assign exp_snp_o = q.busy && q.snp_wait;
  assign exp_mem_o = q.busy && q.mem_wait;
  assign exp_mem_kind_o = q.mem_kind;
  assign exp_da_o = q.busy && q.da_wait;
  assign exp_ack_o = q.busy && q.ack_wait;
  assign exp_wdata_o = q.busy && q.wdata_wait;
  assign exp_rsp_o = q.busy && q.rsp_wait;
  assign exp_alu_o = q.busy && q.atom_wait;
  assign alu_req_o = q.busy && q.atom_pend;

  always_comb begin
    pass_o = '0;
    pass_o.trk = TRK_W'(IDX);
    pass_o.kind = q.pass_kind;
    pass_o.cls = q.info.cls;
    pass_o.opcode = q.info.req.opcode;
    pass_o.line = line_o;
    pass_o.src_id = q.info.req.src_id;
    pass_o.part_id = q.info.req.part_id;
    pass_o.excl = q.info.req.excl;
    pass_o.instr = q.info.req.instr;
    pass_o.has_lb = q.lb_valid;
    pass_o.lb = q.lb;
    pass_o.data_in_lb = q.data_in_lb;
    pass_o.data_dirty = q.data_dirty;
    pass_o.data_fwded = q.data_fwded;
    pass_o.data_poison = q.data_poison;
    pass_o.prior_hit = q.prior_hit;
    pass_o.prior_dirty = q.prior_dirty;
    pass_o.data_placed = q.data_placed;
    pass_o.fill_unplaced = q.fill && !q.lock.slc_valid;
    pass_o.stash_target = q.info.req.stash_nid[CL_W-1:0];
    pass_o.stash_accepted = q.stash_accepted;
    if (!is_stash && (q.info.req.opcode == REQ_WRITE_UNIQUE_FULL_STASH)) begin
      pass_o.opcode = REQ_WRITE_UNIQUE_FULL;
    end else if (!is_stash && (q.info.req.opcode == REQ_WRITE_UNIQUE_PTL_STASH)) begin
      pass_o.opcode = REQ_WRITE_UNIQUE_PTL;
    end
    pass_o.atomic_legal = shn_atomic_legal(q.info.req.opcode, q.info.req.atomic_op, q.info.req.size,
                                           q.info.req.addr[LINE_OFS_W-1:0]);

    snp_cmd_o = '0;
    snp_cmd_o.trk = TRK_W'(IDX);
    snp_cmd_o.line = line_o;
    snp_cmd_o.op = q.snp_op;
    snp_cmd_o.targets = q.snp_targets;
    snp_cmd_o.fwd_nid = q.snp_fwd ? q.info.req.src_id : '0;
    snp_cmd_o.fwd_txn_id = q.snp_fwd ? q.info.req.txn_id : '0;
    snp_cmd_o.qos = q.info.req.qos;
    snp_cmd_o.lb = q.lb;

    mem_cmd_o = '0;
    mem_cmd_o.trk = TRK_W'(IDX);
    mem_cmd_o.kind = q.mem_kind;
    mem_cmd_o.line = line_o;
    // A command that moves no data through the buffer carries no buffer index, so a buffer
    // granted while it waits does not change it
    mem_cmd_o.lb = (q.mem_kind == MEM_READ_DMT) ? '0 : q.lb;
    mem_cmd_o.wbq_idx = q.wbq_idx;
    mem_cmd_o.return_nid = q.info.req.src_id;
    mem_cmd_o.return_txn_id = q.info.req.txn_id;
    mem_cmd_o.qos = q.info.req.qos;
    mem_cmd_o.part_id = q.info.req.part_id;
    mem_cmd_o.exclusive_ok = q.resp_err == ERR_EXOK;
    mem_cmd_o.grant = q.grant;
    mem_cmd_o.wait_comp = q.comp_written || q.snp_after_mem;
    mem_cmd_o.drop = q.mem_drop;

    da_cmd_o = '0;
    da_cmd_o.trk = TRK_W'(IDX);
    da_cmd_o.op = q.da_op;
    da_cmd_o.set = q.slc_set;
    da_cmd_o.way = q.slc_way;
    da_cmd_o.lb = (q.da_op == DA_READ_OUT) ? '0 : q.lb;
    da_cmd_o.line_leaves = q.da_leaves;
    da_cmd_o.victim = (q.da_op == DA_SWAP_LB) || q.da_victim;
    da_cmd_o.wbq_idx = q.wbq_idx;
    da_cmd_o.line = line_o;
    da_cmd_o.tgt_id = q.info.req.src_id;
    da_cmd_o.txn_id = q.info.req.txn_id;
    da_cmd_o.qos = q.info.req.qos;
    da_cmd_o.resp = q.grant;
    da_cmd_o.resp_err = q.resp_err;

    alu_cmd_o = '{
        trk: TRK_W'(IDX),
        opcode: q.info.req.opcode,
        aop: q.info.req.atomic_op,
        size: q.info.req.size,
        offset: q.info.req.addr[LINE_OFS_W-1:0],
        line_lb: q.lb,
        operand_lb: q.alt
    };

    rsp_cmd_o = '0;
    rsp_cmd_o.trk = TRK_W'(IDX);
    rsp_cmd_o.kind = q.rsp_kind;
    rsp_cmd_o.tgt_id = q.info.req.src_id;
    rsp_cmd_o.txn_id = q.info.req.txn_id;
    rsp_cmd_o.qos = q.info.req.qos;
    rsp_cmd_o.resp = q.grant;
    // A ReadUnique served from snoop data is UD only if that data was dirty, whatever the SLC
    // line was, because the SLC copy is dropped. The state is set here rather than when the
    // snoops finish, to keep it off that path.
    if (served_cls == CLS_READ_UNIQUE && q.data_snooped) begin
      rsp_cmd_o.resp.state = q.data_dirty ? ST_UD : ST_UC;
    end
    rsp_cmd_o.resp_err = q.rsp_err;
    rsp_cmd_o.lb = rsp_needs_lb ? q.lb : '0;
    if (q.rsp_kind inside {RC_COMP_DBID, RC_DBID}) begin
      rsp_cmd_o.lb = wdata_lb_o;
    end
    if (q.stash_to_target) begin
      rsp_cmd_o.tgt_id = NID_W'(q.info.req.stash_nid);
      rsp_cmd_o.txn_id = TXN_W'(IDX);
      rsp_cmd_o.resp   = '{pass_dirty: 1'b0, state: ST_UD};
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{da_done_i, ev_i[0], ev_i[2]};

  // Checks
  logic lb_in_use;

  assign lb_in_use = q.snp_pend || q.snp_wait
      || ((q.mem_pend || q.mem_wait) && q.mem_kind != MEM_READ_DMT)
      || ((q.da_pend || q.da_wait) && q.da_op != DA_READ_OUT)
      || ((q.rsp_pend || q.rsp_wait) && rsp_needs_lb) || q.wdata_wait;

  `SHN_ASSERT(a_trk_alloc_free, alloc_i |-> !q.busy, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_lock_busy, (q.lock.slc_valid || q.lock.sf_valid) |-> q.busy, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_retire_unlocks, retire_o |=> !q.lock.slc_valid && !q.lock.sf_valid, clk_i,
              rst_ni)
  `SHN_ASSERT(a_trk_retire_head, retire_o |-> head_i, clk_i, rst_ni)
  // A head displaced by a back-invalidation has not decided. Its pass in flight replays, and its
  // buffer goes back as soon as no pass names it.
  `SHN_ASSERT(a_trk_sleeper_undecided_state,
              q.busy && !head_i |-> q.pass_want || q.pass_fly || q.wbq_wait, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_sleeper_empty_lb,
              q.busy && !head_i |-> !q.data_in_lb && !q.wdata_wait, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_sleeper_returns_lb,
              q.busy && !head_i && q.lb_valid && !q.pass_fly && !pass_held_i
              |=> lb_free_req_o || !q.lb_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_sleeper_returns_alt,
              q.busy && !head_i && q.alt_valid && !q.pass_fly && !pass_held_i
              |=> alt_free_req_o || !q.alt_valid, clk_i, rst_ni)
  // No tracker holds one line buffer while it waits for another: one that needs a pair and
  // still holds half of it is giving that half back
  `SHN_ASSERT(a_trk_pair_lb_returned, q.busy && q.alt_need && q.lb_valid |-> q.lb_free, clk_i,
              rst_ni)
  `SHN_ASSERT(a_trk_pair_alt_returned, q.busy && q.lb_need && q.alt_valid |-> q.alt_return,
              clk_i, rst_ni)
  `SHN_ASSERT(a_trk_pair_request, lb_req_o && lb_pair_o |-> is_atomic && !q.lb_valid
              && !q.alt_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_pair_before_pass,
              pass_req_o && is_atomic && q.pass_kind != PASS_COMPLETE && pass_o.atomic_legal
              |-> q.lb_valid && q.alt_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_sleeper_quiet,
              q.busy && !head_i |-> !q.snp_wait && !q.mem_wait && !q.da_wait && !q.rsp_wait,
              clk_i, rst_ni)
  `SHN_ASSERT(a_trk_sleeper_undecided, res_valid_i && !head_i |-> res_i.replay != RPL_NONE,
              clk_i, rst_ni)
  `SHN_ASSERT(a_trk_free_unused_lb, lb_free_req_o |-> !lb_in_use, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_one_pass, !(q.pass_want && q.pass_fly), clk_i, rst_ni)
  `SHN_ASSERT(a_trk_first_pass_lb,
              pass_req_o && q.pass_kind != PASS_COMPLETE && lb_first |-> q.lb_valid, clk_i, rst_ni)
  // A deciding pass that replayed gives its buffers back before anything else. Nothing names them
  // then, they hold no data, and the tracker waits only to ask for its pass again, which it does
  // once a new grant has brought them back.
  `SHN_ASSERT(a_trk_replay_waits, q.busy && q.rpl_return |-> (q.pass_want || q.wbq_wait)
              && !q.pass_fly && !pass_held_i && q.pass_kind != PASS_COMPLETE, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_replay_empty_lb, q.busy && q.rpl_return |-> !q.data_in_lb && !lb_in_use
              && !q.atom_line && !q.atom_data && !q.stash_build && !q.place_want, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_replay_frees, q.busy && q.rpl_return |-> (!q.lb_valid || q.lb_free)
              && (!q.alt_valid || q.alt_return), clk_i, rst_ni)
  `SHN_ASSERT(a_trk_one_data_op, !(q.da_pend && q.da_wait), clk_i, rst_ni)
  `SHN_ASSERT(a_trk_leaves_on_read,
              q.da_leaves || q.da_victim |-> (q.da_pend || q.da_wait) && q.da_op == DA_READ_LB,
              clk_i, rst_ni)
  `SHN_ASSERT(a_trk_victim_leaves, q.da_victim |-> q.da_leaves, clk_i, rst_ni)

endmodule
