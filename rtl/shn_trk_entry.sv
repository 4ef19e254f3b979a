// One tracker of the POC queue. Its state is a set of pending actions (line buffer,
// pipeline pass, snoop, memory, data-array and response commands) and of waits for the
// completions those actions bring back. The deciding pass result sets the first actions,
// every completion sets the next ones, and a class-specific step runs once the snoops and
// the write data are in. The tracker retires when nothing is pending or awaited, which
// also hands its line to the next tracker.
module shn_trk_entry
  import shn_pkg::*;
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
    input  logic                        res_valid_i,
    input  shn_pass_res_t               res_i,
    input  logic                        wbq_release_i,
    // Command grants
    input  logic                        lb_gnt_i,
    input  logic           [  LB_W-1:0] lb_idx_i,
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
    output logic                        lb_merge_o,
    // Requests
    output logic                        pass_req_o,
    output shn_pass_req_t               pass_o,
    output logic                        lb_req_o,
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

  typedef struct packed {
    // Request and pass
    logic                 busy;
    shn_trk_alloc_t       info;
    logic                 pass_want;
    shn_pass_kind_e       pass_kind;
    logic                 pass_fly;
    logic                 release_seen;
    logic                 wbq_wait;
    // Plan from the deciding pass
    shn_dsrc_e            fallback;
    shn_resp_t            grant;
    shn_resp_err_e        resp_err;
    logic [SLC_SET_W-1:0] slc_set;
    logic [WAY_W-1:0]     slc_way;
    shn_snp_op_e          snp_op;
    logic [N_CLUSTER-1:0] snp_targets;
    logic                 snp_fwd;
    logic                 fill;
    logic                 evict_dirty;
    logic                 mem_queued;
    logic                 complete;
    logic [WBQ_W-1:0]     wbq_idx;
    shn_trk_lock_t        lock;
    logic                 prior_hit;
    logic                 prior_dirty;
    // Line buffer
    logic                 lb_need;
    logic                 lb_valid;
    logic [LB_W-1:0]      lb;
    logic                 lb_free;
    // Pending commands
    logic                 snp_pend;
    logic                 mem_pend;
    shn_mem_kind_e        mem_kind;
    logic                 mem_drop;
    logic                 da_pend;
    shn_da_op_e           da_op;
    logic                 rsp_pend;
    shn_rsp_kind_e        rsp_kind;
    shn_resp_err_e        rsp_err;
    // Steps chained behind a data-array or memory command
    logic                 then_write;
    logic                 then_mem;
    shn_mem_kind_e        then_mem_kind;
    logic                 comp_placed;
    logic                 comp_written;
    logic                 snp_after_mem;
    logic                 old_line_want;
    logic                 read_merge;
    logic                 place_want;
    logic                 cancel;
    // Waits
    logic                 snp_wait;
    logic                 mem_wait;
    logic                 da_wait;
    logic                 rsp_wait;
    logic                 ack_wait;
    logic                 wdata_wait;
    // Atomics: the old line's buffer beside the operand's, and the ALU
    logic                 alt_need;
    logic                 alt_valid;
    logic [LB_W-1:0]      alt;
    logic                 alt_free;
    logic                 atom_pend;
    logic                 atom_wait;
    logic                 atom_skip;
    logic                 atom_placing;
    // Stashing writes: the new line is built, offered to the target, and answered
    logic                 stash_build;
    logic                 stash_mem;
    logic                 stash_data;
    logic                 stash_sent;
    logic                 stash_accepted;
    logic                 stash_to_target;
    // Data held in the line buffer
    logic                 data_in_lb;
    logic                 data_dirty;
    logic                 data_poison;
    logic                 data_fwded;
    logic                 data_placed;
    logic                 fill_bad;
  } state_t;

  state_t q;
  state_t d;
  logic   idle;

  assign idle = !(q.pass_want || q.pass_fly || q.wbq_wait || q.lb_need || q.lb_valid || q.lb_free
      || q.snp_pend || q.mem_pend || q.da_pend || q.rsp_pend || q.snp_wait || q.mem_wait
      || q.da_wait || q.rsp_wait || q.ack_wait || q.wdata_wait || q.place_want
      || q.old_line_want || q.alt_need || q.alt_valid || q.atom_pend || q.atom_wait
      || q.stash_build);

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
  shn_mem_kind_e write_kind;

  assign is_req = q.info.kind == TRK_REQ;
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

  // A partial write with nothing to merge goes to memory with its own byte enables
  assign write_kind = (partial && !q.data_in_lb) ? MEM_WRITE_PTL : MEM_WRITE;

  // Start of a data path to the requester
  logic          dispatch;
  shn_dsrc_e     dispatch_src;
  // The requester has its data: write back, fill or free the line buffer
  logic          after_data;
  // Placement of the line buffer's data: SLC line copied in first, way written, memory written
  logic          place;
  logic          place_read;
  logic          place_fill;
  logic          place_swap;
  logic          place_mem;
  logic          place_drop;
  shn_mem_kind_e place_kind;
  // Requests for a completing pass and for Comp
  logic          want_complete;
  logic          send_comp;
  logic          send_dbid;
  // Atomic steps: old line fetched, new line placed, answer without the ALU
  logic          atom_fetch;
  shn_dsrc_e     atom_fetch_src;
  logic          atom_placed;
  logic          atom_refuse;

  always_comb begin
    d = q;
    dispatch = 1'b0;
    dispatch_src = DSRC_NONE;
    after_data = 1'b0;
    place = 1'b0;
    place_read = 1'b0;
    place_fill = 1'b0;
    place_swap = 1'b0;
    place_mem = 1'b0;
    place_drop = 1'b0;
    place_kind = MEM_WRITE;
    want_complete = 1'b0;
    send_comp = 1'b0;
    send_dbid = 1'b0;
    atom_fetch = 1'b0;
    atom_fetch_src = DSRC_NONE;
    atom_placed = 1'b0;
    atom_refuse = 1'b0;

    // Grants
    if (pass_gnt_i) begin
      d.pass_want = 1'b0;
      d.pass_fly = 1'b1;
      d.release_seen = 1'b0;
    end
    if (wbq_release_i && q.pass_fly) begin
      d.release_seen = 1'b1;
    end
    if (lb_gnt_i) begin
      d.lb_need = 1'b0;
      d.lb_valid = 1'b1;
      d.lb = lb_idx_i;
    end
    if (alt_free_gnt_i) begin
      d.alt_free  = 1'b0;
      d.alt_valid = 1'b0;
    end
    if (lb_free_gnt_i) begin
      d.lb_free  = 1'b0;
      d.lb_valid = 1'b0;
    end

    // An atomic's old line stays in its buffer, and the operand gets a new one
    if (lb_gnt_i && q.alt_need) begin
      d.alt_need  = 1'b0;
      d.alt_valid = 1'b1;
      d.alt       = q.lb;
      send_dbid   = 1'b1;
    end
    if (snp_gnt_i) begin
      d.snp_pend = 1'b0;
      d.snp_wait = 1'b1;
    end
    if (mem_gnt_i) begin
      d.mem_pend = 1'b0;
      d.mem_wait = 1'b1;
    end
    if (da_gnt_i) begin
      d.da_pend = 1'b0;
      d.da_wait = 1'b1;
    end
    if (rsp_gnt_i) begin
      d.rsp_pend = 1'b0;
      d.rsp_wait = 1'b1;
    end

    // Write-back queue released a line: a waiting pass asks again
    if (wbq_release_i && q.wbq_wait) begin
      d.wbq_wait  = 1'b0;
      d.pass_want = 1'b1;
    end

    // Pass result
    if (res_valid_i) begin
      d.pass_fly = 1'b0;
      if (res_i.replay != RPL_NONE) begin
        if (q.pass_kind != PASS_COMPLETE) begin
          d.pass_kind = PASS_REPLAY;
        end
        if (res_i.replay == RPL_NO_LB && !d.lb_valid) begin
          d.lb_need = 1'b1;
        end
        // A release seen while the pass was in flight may be the one it waited for
        if (res_i.replay == RPL_WBQ_HIT && !q.release_seen && !wbq_release_i) begin
          d.wbq_wait = 1'b1;
        end else begin
          d.pass_want = 1'b1;
        end
      end else begin
        if (res_i.slc_lock) begin
          d.lock.slc_valid = 1'b1;
          d.lock.slc_set   = res_i.slc_set;
          d.lock.slc_way   = res_i.slc_way;
        end
        if (res_i.sf_lock) begin
          d.lock.sf_valid = 1'b1;
          d.lock.sf_set   = res_i.sf_set;
          d.lock.sf_way   = res_i.sf_way;
        end
        if (res_i.evict_dirty || res_i.mem_write) begin
          d.wbq_idx = res_i.wbq_idx;
        end
        if (res_i.slc_lock || q.pass_kind != PASS_COMPLETE) begin
          d.slc_set = res_i.slc_set;
          d.slc_way = res_i.slc_way;
        end

        if (q.pass_kind == PASS_COMPLETE) begin
          // Completing pass: place what it decided
          d.complete   = 1'b0;
          place        = 1'b1;
          place_read   = res_i.slc_to_lb;
          place_fill   = res_i.fill;
          place_swap   = res_i.evict_dirty;
          place_mem    = res_i.mem_write;
          place_kind   = (is_copy_back && !full_copy_back) ? MEM_WRITE_PTL : MEM_WRITE;
          d.read_merge = is_copy_back && !full_copy_back && res_i.slc_to_lb;
          if (is_cmo) begin
            if (res_i.mem_write) begin
              d.comp_written = 1'b1;
            end else begin
              send_comp = 1'b1;
            end
          end
          if (is_atomic) begin
            d.atom_placing = 1'b1;
          end
          // A declined stash answers R once the node has placed the line
          if (is_stash && !q.stash_accepted) begin
            d.comp_placed = 1'b1;
            send_comp     = !res_i.fill && !res_i.mem_write;
          end
          if (is_write) begin
            // WriteDataCancel: only dirty snoop data is placed, Comp follows. A miss without it
            // drops the memory write that the deciding pass queued.
            d.comp_placed = 1'b1;
            place_fill = res_i.fill;
            place_mem = q.mem_queued;
            place_drop = !q.data_in_lb;
            send_comp = !place_fill && !place_mem;
          end
        end else begin
          d.fallback = res_i.dsrc_fallback;
          d.grant = res_i.grant;
          d.resp_err = res_i.resp_err;
          d.snp_op = res_i.snp_op;
          d.snp_targets = res_i.snp_targets;
          d.snp_fwd = res_i.snp_fwd;
          d.complete = res_i.complete_pass;
          d.ack_wait = ack_expected;
          d.fill = res_i.fill;
          d.evict_dirty = res_i.evict_dirty;
          d.mem_queued = res_i.mem_write;
          d.prior_hit = res_i.slc_hit;
          d.prior_dirty = res_i.slc_dirty;
          if (is_flush) begin
            place      = 1'b1;
            place_read = res_i.slc_to_lb;
            place_mem  = res_i.mem_write;
          end else if (is_copy_back) begin
            d.rsp_pend   = 1'b1;
            d.rsp_kind   = RC_COMP_DBID;
            d.rsp_err    = ERR_OK;
            d.wdata_wait = 1'b1;
          end else if (is_write) begin
            // A partial write that hits reads the SLC line in under its data, after the snoops,
            // because dirty snoop data is the newer old line
            d.snp_pend = res_i.snp_valid;
            send_dbid  = 1'b1;
            if (partial && res_i.fill && res_i.snp_valid) begin
              d.old_line_want = 1'b1;
            end else if (partial && res_i.fill) begin
              d.da_pend    = 1'b1;
              d.da_op      = DA_READ_LB;
              d.read_merge = 1'b1;
            end
          end else if (is_cmo && !res_i.snp_valid) begin
            if (res_i.mem_write) begin
              place          = 1'b1;
              place_read     = res_i.slc_to_lb;
              place_mem      = 1'b1;
              d.comp_written = 1'b1;
            end else begin
              send_comp = 1'b1;
            end
          end else if (is_cmo && res_i.mem_write) begin
            // CleanShared with a dirty SLC line and a unique holder writes the SLC line first.
            // The snoop waits for memory's Comp, so the holder's newer data cannot be overtaken.
            place           = 1'b1;
            place_read      = res_i.slc_to_lb;
            place_mem       = 1'b1;
            d.snp_after_mem = 1'b1;
          end else if (is_stash) begin
            // The old line of a partial stash goes under its data: dirty snoop data, else the
            // SLC line, else memory. Memory data cannot merge, so DBIDResp waits for it.
            d.snp_pend    = res_i.snp_valid;
            d.stash_build = 1'b1;
            if (!partial || res_i.slc_hit) begin
              send_dbid = 1'b1;
            end
            if (partial && res_i.slc_hit && res_i.snp_valid) begin
              d.old_line_want = 1'b1;
            end else if (partial && res_i.slc_hit) begin
              d.da_pend    = 1'b1;
              d.da_op      = DA_READ_LB;
              d.read_merge = 1'b1;
            end else if (partial && res_i.snp_valid) begin
              d.stash_mem = 1'b1;
            end else if (partial) begin
              d.mem_pend = 1'b1;
              d.mem_kind = MEM_READ_NODE;
            end
          end else if (is_atomic) begin
            // An illegal atomic only takes its data; the others fetch the old line first
            if (res_i.resp_err == ERR_NDERR) begin
              d.atom_skip = 1'b1;
              send_dbid   = 1'b1;
            end else if (res_i.snp_valid) begin
              d.snp_pend = 1'b1;
            end else begin
              atom_fetch     = 1'b1;
              atom_fetch_src = res_i.dsrc;
            end
          end else if (res_i.snp_valid) begin
            d.lb_need  = !q.lb_valid;
            d.snp_pend = 1'b1;
          end else begin
            dispatch = 1'b1;
            dispatch_src = res_i.dsrc;
            want_complete = res_i.complete_pass;
          end
        end
      end
    end

    // Snoops collected
    if (snp_done_valid_i) begin
      d.snp_wait = 1'b0;
      d.data_poison = snp_done_i.data_poison;
      if (q.info.kind == TRK_BACK_INV || (q.snp_fwd && snp_done_i.fwded)) begin
        // Dirty data stays with the node; the requester, if any, got its copy
        if ((snp_done_i.data_rcvd && snp_done_i.data_dirty) || q.complete) begin
          d.data_in_lb  = snp_done_i.data_rcvd;
          d.data_dirty  = snp_done_i.data_rcvd && snp_done_i.data_dirty;
          d.data_fwded  = q.snp_fwd && snp_done_i.fwded;
          want_complete = 1'b1;
        end
      end else if (is_write) begin
        d.data_in_lb = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        d.data_dirty = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        d.old_line_want = 1'b0;
        if (q.old_line_want && !d.data_dirty) begin
          d.da_pend    = 1'b1;
          d.da_op      = DA_READ_LB;
          d.read_merge = 1'b1;
        end
      end else if (is_cmo || (q.info.cls == CLS_DATALESS)) begin
        // Comp of a dataless request follows the last answer; a CMO's waits for memory
        d.data_in_lb  = snp_done_i.data_rcvd;
        d.data_dirty  = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        want_complete = q.complete || d.data_dirty;
        if (q.info.cls == CLS_DATALESS || !want_complete) begin
          send_comp = 1'b1;
        end
      end else if (is_stash && q.stash_sent) begin
        // The target's answer to SnpStash
        d.stash_accepted = snp_done_i.stash_accepted;
        if (snp_done_i.stash_accepted) begin
          d.stash_to_target = 1'b1;
          d.rsp_pend        = 1'b1;
          d.rsp_kind        = RC_COMP_DATA_LB;
          d.rsp_err         = ERR_OK;
        end else begin
          want_complete = 1'b1;
        end
      end else if (is_stash) begin
        d.data_in_lb    = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        d.data_dirty    = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        d.old_line_want = 1'b0;
        d.stash_mem     = 1'b0;
        if (q.old_line_want && !d.data_dirty) begin
          d.da_pend    = 1'b1;
          d.da_op      = DA_READ_LB;
          d.read_merge = 1'b1;
        end else if (q.stash_mem && !d.data_dirty) begin
          d.mem_pend = 1'b1;
          d.mem_kind = MEM_READ_NODE;
        end else if (q.stash_mem) begin
          send_dbid = 1'b1;
        end
      end else if (is_atomic) begin
        if (snp_done_i.data_rcvd) begin
          d.data_in_lb = 1'b1;
          d.alt_need   = 1'b1;
        end else begin
          atom_fetch     = 1'b1;
          atom_fetch_src = q.fallback;
        end
      end else if (snp_done_i.data_rcvd) begin
        d.data_in_lb = 1'b1;
        d.data_dirty = snp_done_i.data_dirty;
        d.rsp_pend = 1'b1;
        d.rsp_kind = RC_COMP_DATA_LB;
        d.rsp_err = q.resp_err;
      end else begin
        dispatch = 1'b1;
        dispatch_src = q.fallback;
        want_complete = q.complete;
      end
    end

    // Memory
    if (mem_done_valid_i) begin
      d.mem_wait = 1'b0;
      unique case (q.mem_kind)
        MEM_READ_DMT: begin
          if (mem_done_i.err == ERR_NDERR) begin
            d.rsp_pend = 1'b1;
            d.rsp_kind = RC_COMP_DATA_ERR;
            d.rsp_err  = ERR_NDERR;
          end
        end
        MEM_READ_NODE: begin
          if (is_stash) begin
            send_dbid = 1'b1;
          end else if (is_atomic) begin
            // An old line read with an error is not used, and a DERR line goes back as it came
            if (mem_done_i.err == ERR_OK) begin
              d.alt_need = 1'b1;
            end else if (mem_done_i.err == ERR_DERR) begin
              d.atom_skip = 1'b1;
              d.resp_err  = ERR_DERR;
              d.alt_need  = 1'b1;
            end else begin
              d.atom_skip = 1'b1;
              d.resp_err  = ERR_NDERR;
              send_dbid   = 1'b1;
            end
          end else begin
            d.rsp_pend   = 1'b1;
            d.data_in_lb = mem_done_i.err != ERR_NDERR;
            d.fill_bad   = mem_done_i.err != ERR_OK;
            if (mem_done_i.err == ERR_NDERR) begin
              d.rsp_kind = RC_COMP_DATA_ERR;
              d.rsp_err  = ERR_NDERR;
            end else begin
              d.rsp_kind = RC_COMP_DATA_LB;
              d.rsp_err  = (mem_done_i.err == ERR_DERR) ? ERR_DERR : q.resp_err;
            end
          end
        end
        default: begin
          // The write-back queue now owns the line buffer
          d.lb_valid   = 1'b0;
          d.data_in_lb = 1'b0;
          d.mem_drop   = 1'b0;
          if (mem_done_i.err == ERR_NDERR) begin
            d.resp_err = ERR_NDERR;
          end
          if (q.snp_after_mem) begin
            d.snp_after_mem = 1'b0;
            d.lb_need       = 1'b1;
            d.snp_pend      = 1'b1;
          end
          send_comp   = q.comp_written || q.comp_placed;
          atom_placed = q.atom_placing;
        end
      endcase
    end

    // Data array
    if (da_done_valid_i) begin
      d.da_wait = 1'b0;
      unique case (q.da_op)
        DA_WRITE_LB: begin
          if (q.then_mem) begin
            d.mem_pend = 1'b1;
            d.mem_kind = q.then_mem_kind;
            d.then_mem = 1'b0;
          end else begin
            send_comp   = q.comp_placed;
            atom_placed = q.atom_placing;
          end
        end
        DA_SWAP_LB: begin
          // The line buffer now holds the dirty victim
          d.mem_pend = 1'b1;
          d.mem_kind = MEM_WRITE;
        end
        DA_READ_LB: begin
          if (q.then_write) begin
            d.da_pend = 1'b1;
            d.da_op   = DA_WRITE_LB;
          end else if (q.then_mem) begin
            d.mem_pend = 1'b1;
            d.mem_kind = q.then_mem_kind;
          end else if (is_atomic) begin
            d.data_in_lb = 1'b1;
            d.alt_need   = 1'b1;
          end
          d.then_write = 1'b0;
          d.then_mem   = 1'b0;
          d.read_merge = 1'b0;
        end
        default: ;
      endcase
    end

    // CompAck
    if (ev_valid_i[0]) begin
      d.ack_wait = 1'b0;
    end

    // Write data in the line buffer, or cancelled
    if (ev_valid_i[1]) begin
      d.wdata_wait  = 1'b0;
      d.data_poison = ev_i[1].poison;
      if (is_copy_back) begin
        d.data_in_lb = ev_i[1].ev == EV_WDATA && ev_i[1].resp.state != ST_I;
        d.data_dirty = d.data_in_lb && (ev_i[1].resp.pass_dirty || ev_i[1].resp.state == ST_UD);
        if (!full_copy_back) begin
          want_complete = 1'b1;
        end else begin
          want_complete = !d.data_in_lb || (d.data_dirty != implied_dirty);
          // What the deciding pass prepared is placed now: the way or memory for valid data,
          // only the dirty victim for data in state I. Clean data or data in state I with no
          // way makes no memory write, so its held queue entry is dropped.
          if (d.data_in_lb && (q.fill || q.mem_queued)) begin
            place      = 1'b1;
            place_fill = q.fill;
            place_swap = q.evict_dirty;
            place_mem  = !q.fill && q.mem_queued;
            place_drop = !d.data_dirty;
          end else if (!d.data_in_lb) begin
            place      = 1'b1;
            place_read = q.fill && q.evict_dirty;
            place_mem  = q.evict_dirty || q.mem_queued;
            place_drop = !q.evict_dirty;
          end
        end
      end else if (is_write) begin
        d.place_want = 1'b1;
        d.cancel = ev_i[1].ev == EV_WDATA_CANCEL;
      end else if (is_stash) begin
        d.stash_data = 1'b1;
        d.cancel     = ev_i[1].ev == EV_WDATA_CANCEL;
      end else if (is_atomic) begin
        atom_refuse = q.atom_skip;
        d.atom_pend = !q.atom_skip;
      end else begin
        d.data_in_lb = ev_i[1].ev == EV_WDATA && ev_i[1].resp.state != ST_I;
        d.data_dirty = ev_i[1].ev == EV_WDATA && (ev_i[1].resp.pass_dirty || ev_i[1].resp.state == ST_UD);
        want_complete = 1'b1;
      end
    end

    // The write data, every snoop answer and the old line are in: place the new line. After
    // WriteDataCancel a completing pass decides what the snoop data and the dirty bit become.
    if (q.place_want && !q.snp_pend && !q.snp_wait && !q.old_line_want && !q.da_pend
        && !q.da_wait) begin
      d.place_want = 1'b0;
      if (q.cancel) begin
        want_complete = 1'b1;
      end else begin
        d.comp_placed = 1'b1;
        place         = 1'b1;
        place_fill    = q.fill;
        place_mem     = !q.fill && q.mem_queued;
        place_kind    = write_kind;
      end
    end

    // Response sent
    if (ev_valid_i[2]) begin
      d.rsp_wait = 1'b0;
      after_data = !is_atomic && !is_stash && q.rsp_kind inside {RC_COMP_DATA_LB, RC_COMP_DATA_ERR};
      // The target has the line: it acknowledges, R gets Comp, and the SLC copy goes
      if (q.stash_to_target) begin
        d.stash_to_target = 1'b0;
        d.ack_wait        = 1'b1;
        send_comp         = 1'b1;
        want_complete     = 1'b1;
      end
    end

    // A fill whose memory data has an error leaves the SLC, and only its dirty victim is written
    if (after_data) begin
      if (q.data_dirty || q.complete) begin
        want_complete = 1'b1;
      end else if (q.fill && !q.lock.slc_valid) begin
        // An instruction fill with good data takes its way in a completing pass
        want_complete = q.lb_valid && !q.fill_bad;
      end else if (q.fill && q.lb_valid && q.fill_bad) begin
        want_complete = 1'b1;
        d.data_in_lb  = 1'b0;
        place         = q.evict_dirty;
        place_read    = 1'b1;
        place_mem     = 1'b1;
      end else if (q.fill && q.lb_valid) begin
        d.da_pend = 1'b1;
        d.da_op   = q.evict_dirty ? DA_SWAP_LB : DA_WRITE_LB;
      end
    end

    // The new line is complete: offer it to the target. A cancelled partial write is not offered,
    // and the node keeps any dirty snoop data as after a decline.
    if (q.stash_build && q.stash_data && !q.snp_pend && !q.snp_wait && !q.old_line_want
        && !q.stash_mem && !q.da_pend && !q.da_wait && !q.mem_pend && !q.mem_wait) begin
      d.stash_build = 1'b0;
      d.stash_sent  = 1'b1;
      if (q.cancel) begin
        want_complete = 1'b1;
      end else begin
        d.data_in_lb  = 1'b1;
        d.data_dirty  = 1'b1;
        d.snp_pend    = 1'b1;
        d.snp_op      = SNP_STASH;
        d.snp_targets = N_CLUSTER'(1) << q.info.req.stash_nid[CL_W-1:0];
        d.snp_fwd     = 1'b0;
      end
    end

    // Atomics
    if (alu_gnt_i) begin
      d.atom_pend = 1'b0;
      d.atom_wait = 1'b1;
    end

    // The ALU wrote the new line over the old one and, except for AtomicStore, copied the old line
    // into the operand's buffer. The new line is placed by a completing pass.
    if (alu_done_valid_i) begin
      d.atom_wait = 1'b0;
      if (alu_done_i.illegal) begin
        d.resp_err  = ERR_NDERR;
        d.alt_free  = 1'b1;
        atom_refuse = 1'b1;
      end else begin
        d.lb          = q.alt;
        d.alt         = q.lb;
        d.alt_free    = atomic_store;
        d.data_in_lb  = 1'b1;
        d.data_dirty  = 1'b1;
        want_complete = 1'b1;
      end
    end

    if (atom_fetch) begin
      unique case (atom_fetch_src)
        DSRC_SLC: begin
          d.da_pend = 1'b1;
          d.da_op   = DA_READ_LB;
        end
        default: begin
          d.mem_pend = 1'b1;
          d.mem_kind = MEM_READ_NODE;
        end
      endcase
    end

    // AtomicStore gets Comp; the others get the old line from its buffer, or zero data on an error
    if (atom_placed) begin
      d.atom_placing = 1'b0;
      if (atomic_store) begin
        send_comp = 1'b1;
      end else if (d.resp_err == ERR_NDERR) begin
        d.alt_free  = 1'b1;
        atom_refuse = 1'b1;
      end else begin
        // The new line's buffer is still ours unless the write-back queue took it
        d.alt_valid = d.lb_valid;
        d.alt_free  = d.lb_valid;
        d.alt       = q.lb;
        d.lb        = q.alt;
        d.lb_valid  = 1'b1;
        d.rsp_pend  = 1'b1;
        d.rsp_kind  = RC_COMP_DATA_LB;
        d.rsp_err   = ERR_OK;
      end
    end

    if (atom_refuse && atomic_store) begin
      send_comp = 1'b1;
    end else if (atom_refuse && (d.resp_err == ERR_DERR)) begin
      d.lb       = q.alt;
      d.alt      = q.lb;
      d.alt_free = 1'b1;
      d.rsp_pend = 1'b1;
      d.rsp_kind = RC_COMP_DATA_LB;
      d.rsp_err  = ERR_DERR;
    end else if (atom_refuse) begin
      d.rsp_pend = 1'b1;
      d.rsp_kind = RC_COMP_DATA_ERR;
      d.rsp_err  = ERR_NDERR;
    end

    if (dispatch) begin
      unique case (dispatch_src)
        DSRC_SLC: begin
          d.da_pend = 1'b1;
          d.da_op   = DA_READ_OUT;
        end
        DSRC_MEM_DMT: begin
          d.mem_pend = 1'b1;
          d.mem_kind = MEM_READ_DMT;
        end
        DSRC_MEM_NODE: begin
          d.lb_need  = !q.lb_valid;
          d.mem_pend = 1'b1;
          d.mem_kind = MEM_READ_NODE;
        end
        DSRC_LB, DSRC_SNOOP: begin
          d.rsp_pend = 1'b1;
          d.rsp_kind = RC_COMP_DATA_LB;
          d.rsp_err  = d.resp_err;
        end
        DSRC_ERROR: begin
          d.rsp_pend = 1'b1;
          d.rsp_kind = RC_COMP_DATA_ERR;
          d.rsp_err  = ERR_NDERR;
        end
        default: send_comp = 1'b1;
      endcase
    end

    // Placement
    if (place) begin
      d.data_placed = d.data_placed || place_fill;
      if (place_read) begin
        d.da_pend       = 1'b1;
        d.da_op         = DA_READ_LB;
        d.then_write    = place_fill;
        d.then_mem      = place_mem;
        d.then_mem_kind = place_kind;
      end else if (place_fill) begin
        d.da_pend = 1'b1;
        d.da_op   = place_swap ? DA_SWAP_LB : DA_WRITE_LB;
        // The same data can go to the SLC line and then to memory (CleanShared)
        if (!place_swap && place_mem) begin
          d.then_mem      = 1'b1;
          d.then_mem_kind = place_kind;
        end
      end else if (place_mem) begin
        d.mem_pend = 1'b1;
        d.mem_kind = place_kind;
        d.mem_drop = place_drop;
      end
    end

    // Responses
    if (send_comp) begin
      d.rsp_pend = 1'b1;
      d.rsp_kind = RC_COMP;
      d.rsp_err  = d.resp_err;
    end
    if (send_dbid) begin
      d.rsp_pend   = 1'b1;
      d.rsp_kind   = RC_DBID;
      d.rsp_err    = ERR_OK;
      d.wdata_wait = 1'b1;
    end

    // A completing pass holds a line buffer, so it can take a write-back queue entry
    if (want_complete) begin
      d.pass_want = 1'b1;
      d.pass_kind = PASS_COMPLETE;
      d.lb_need   = !d.lb_valid;
    end

    // A line buffer that nothing will use again is freed. An instruction fill keeps its buffer
    // until its response is out, because only then does it write the data or just the victim.
    d.lb_free = d.lb_valid && !(d.pass_want || d.pass_fly || d.wbq_wait || d.snp_pend || d.snp_wait
        || ((d.mem_pend || d.mem_wait) && d.mem_kind != MEM_READ_DMT)
        || ((d.da_pend || d.da_wait) && d.da_op != DA_READ_OUT)
        || ((d.rsp_pend || d.rsp_wait) && d.rsp_kind inside {RC_COMP_DATA_LB, RC_COMP_DBID, RC_DBID})
        || d.wdata_wait || d.place_want || d.old_line_want || d.alt_need || d.atom_pend
        || d.atom_wait || d.stash_build
        || (d.fill && (d.info.cls == CLS_READ) && (d.mem_pend || d.mem_wait || d.rsp_pend || d.rsp_wait)));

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
  assign lb_merge_o = q.lb_valid && q.read_merge;

  // A pass that will need a line buffer waits for it
  assign pass_req_o = q.busy && head_i && q.pass_want && !q.lb_need;
  assign lb_req_o = q.busy && head_i && ((q.lb_need && !q.lb_valid) || q.alt_need);
  assign lb_free_req_o = q.busy && q.lb_free && q.lb_valid;
  assign alt_free_req_o = q.busy && q.alt_free && q.alt_valid;
  assign alt_lb_o = q.alt;
  assign snp_req_o = q.busy && head_i && q.snp_pend && q.lb_valid;
  assign mem_req_o = q.busy && q.mem_pend && (q.mem_kind == MEM_READ_DMT || q.lb_valid);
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
        line_lb: q.alt,
        operand_lb: q.lb
    };

    rsp_cmd_o = '0;
    rsp_cmd_o.trk = TRK_W'(IDX);
    rsp_cmd_o.kind = q.rsp_kind;
    rsp_cmd_o.tgt_id = q.info.req.src_id;
    rsp_cmd_o.txn_id = q.info.req.txn_id;
    rsp_cmd_o.qos = q.info.req.qos;
    rsp_cmd_o.resp = q.grant;
    rsp_cmd_o.resp_err = q.rsp_err;
    rsp_cmd_o.lb = rsp_needs_lb ? q.lb : '0;
    if (q.stash_to_target) begin
      rsp_cmd_o.tgt_id = NID_W'(q.info.req.stash_nid);
      rsp_cmd_o.txn_id = TXN_W'(IDX);
      rsp_cmd_o.resp   = '{pass_dirty: 1'b0, state: ST_UD};
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{res_i.trk, res_i.kind, res_i.bi_issued, res_i.slc_clean,
                           snp_done_i.trk, snp_done_i.still_holding,
                           snp_done_i.err, alu_done_i.trk, mem_done_i.trk, mem_done_i.kind, da_done_i,
                           ev_i[0], ev_i[1].trk, ev_i[2]};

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
  `SHN_ASSERT(
      a_trk_sleeper_quiet,
      q.busy && !head_i |-> !q.pass_fly && !q.lb_valid && !q.snp_wait && !q.mem_wait && !q.da_wait && !q.rsp_wait,
      clk_i, rst_ni)
  `SHN_ASSERT(a_trk_free_unused_lb, lb_free_req_o |-> !lb_in_use, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_one_pass, !(q.pass_want && q.pass_fly), clk_i, rst_ni)
  `SHN_ASSERT(a_trk_first_pass_lb,
              pass_req_o && q.pass_kind == PASS_FIRST && lb_first |-> q.lb_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_trk_one_data_op, !(q.da_pend && q.da_wait), clk_i, rst_ni)

endmodule
