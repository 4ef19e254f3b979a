// Grants and pass results of one tracker. A deciding pass sets the tracker's plan and its first
// commands, and a completing pass places what it decided. Later stages of the tracker see the
// next state and the steps asked of them.
module shn_trk_plan
  import shn_pkg::*;
  import shn_trk_pkg::*;
(
    input  shn_trk_state_t             state_q_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_trk_kind_t              kind_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Grants
    input  logic                       pass_gnt_i,
    input  logic                       wbq_release_i,
    input  logic                       lb_gnt_i,
    input  logic           [ LB_W-1:0] lb_idx_i,
    input  logic           [ LB_W-1:0] lb_pair_idx_i,
    input  logic                       lb_free_gnt_i,
    input  logic                       alt_free_gnt_i,
    input  logic                       snp_gnt_i,
    input  logic                       mem_gnt_i,
    input  logic                       da_gnt_i,
    input  logic                       rsp_gnt_i,
    // Pass result
    input  logic                       res_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_pass_res_t              res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output shn_trk_state_t             state_o,
    output shn_trk_step_t              step_o
);

  // Only some fields of the state matter here
  /* verilator lint_off UNUSEDSIGNAL */
  shn_trk_state_t q;
  /* verilator lint_on UNUSEDSIGNAL */
  shn_trk_state_t d;
  shn_trk_step_t  step;

  assign q = state_q_i;

  always_comb begin
    d = state_q_i;
    step = TRK_STEP_NONE;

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
    if (lb_gnt_i && q.alt_need) begin
      d.alt_need  = 1'b0;
      d.alt_valid = 1'b1;
      d.alt       = lb_pair_idx_i;
    end
    if (alt_free_gnt_i) begin
      d.alt_free  = 1'b0;
      d.alt_valid = 1'b0;
    end
    if (lb_free_gnt_i) begin
      d.lb_free  = 1'b0;
      d.lb_valid = 1'b0;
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
        // A back-invalidation that found no entry for it sleeps like one behind a queued line.
        // It is woken by a release or by the turn passing to it, both of which come in on
        // wbq_release_i. A release seen while the pass was in flight may be the one it waited for.
        if ((res_i.replay == RPL_WBQ_HIT || (res_i.replay == RPL_WBQ_FULL && kind_i.back_inv))
            && !q.release_seen && !wbq_release_i) begin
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

        // A line read with neither a fill nor a clean bit is a drop, so the line leaves the SLC
        step.place_leaves = res_i.slc_to_lb && !res_i.slc_clean && !res_i.fill;

        if (q.pass_kind == PASS_COMPLETE) begin
          // Completing pass: place what it decided
          d.complete      = 1'b0;
          step.place      = 1'b1;
          step.place_read = res_i.slc_to_lb;
          step.place_fill = res_i.fill;
          step.place_swap = res_i.evict_dirty;
          step.place_mem  = res_i.mem_write;
          step.place_kind = (kind_i.copy_back && !kind_i.full_copy_back) ? MEM_WRITE_PTL
                                                                          : MEM_WRITE;
          d.read_merge    = kind_i.copy_back && !kind_i.full_copy_back && res_i.slc_to_lb;
          if (kind_i.cmo) begin
            if (res_i.mem_write) begin
              d.comp_written = 1'b1;
            end else begin
              step.send_comp = 1'b1;
            end
          end
          if (kind_i.atomic) begin
            d.atom_placing = 1'b1;
          end
          // A declined stash answers R once the node has placed the line
          if (kind_i.stash && !q.stash_accepted) begin
            d.comp_placed  = 1'b1;
            step.send_comp = !res_i.fill && !res_i.mem_write;
          end
          if (kind_i.write) begin
            // WriteDataCancel: only dirty snoop data is placed, Comp follows. A miss without it
            // drops the memory write that the deciding pass queued.
            d.comp_placed = 1'b1;
            step.place_fill = res_i.fill;
            step.place_mem = q.mem_queued;
            step.place_drop = !q.data_in_lb;
            step.send_comp = !step.place_fill && !step.place_mem;
          end
        end else begin
          d.fallback = res_i.dsrc_fallback;
          d.grant = res_i.grant;
          d.resp_err = res_i.resp_err;
          d.snp_op = res_i.snp_op;
          d.snp_targets = res_i.snp_targets;
          d.snp_fwd = res_i.snp_fwd;
          d.complete = res_i.complete_pass;
          d.ack_wait = kind_i.ack_expected;
          d.fill = res_i.fill;
          d.evict_dirty = res_i.evict_dirty;
          d.mem_queued = res_i.mem_write;
          d.prior_hit = res_i.slc_hit;
          d.prior_dirty = res_i.slc_dirty;
          if (kind_i.flush) begin
            step.place      = 1'b1;
            step.place_read = res_i.slc_to_lb;
            step.place_mem  = res_i.mem_write;
          end else if (kind_i.copy_back) begin
            d.rsp_pend   = 1'b1;
            d.rsp_kind   = RC_COMP_DBID;
            d.rsp_err    = ERR_OK;
            d.wdata_wait = 1'b1;
          end else if (kind_i.write) begin
            // A partial write that hits reads the SLC line in under its data, after the snoops,
            // because dirty snoop data is the newer old line
            d.snp_pend     = res_i.snp_valid;
            step.send_dbid = 1'b1;
            if (kind_i.partial && res_i.fill && res_i.snp_valid) begin
              d.old_line_want = 1'b1;
            end else if (kind_i.partial && res_i.fill) begin
              d.da_pend    = 1'b1;
              d.da_op      = DA_READ_LB;
              d.read_merge = 1'b1;
            end
          end else if (kind_i.cmo && !res_i.snp_valid) begin
            if (res_i.mem_write) begin
              step.place      = 1'b1;
              step.place_read = res_i.slc_to_lb;
              step.place_mem  = 1'b1;
              d.comp_written  = 1'b1;
            end else begin
              step.send_comp = 1'b1;
            end
          end else if (kind_i.cmo && res_i.mem_write) begin
            // CleanShared with a dirty SLC line and a unique holder writes the SLC line first.
            // The snoop waits for memory's Comp, so the holder's newer data cannot be overtaken.
            step.place      = 1'b1;
            step.place_read = res_i.slc_to_lb;
            step.place_mem  = 1'b1;
            d.snp_after_mem = 1'b1;
          end else if (kind_i.stash) begin
            // The old line of a partial stash goes under its data: dirty snoop data, else the
            // SLC line, else memory. Memory data cannot merge, so DBIDResp waits for it.
            d.snp_pend    = res_i.snp_valid;
            d.stash_build = 1'b1;
            if (!kind_i.partial || res_i.slc_hit) begin
              step.send_dbid = 1'b1;
            end
            if (kind_i.partial && res_i.slc_hit && res_i.snp_valid) begin
              d.old_line_want = 1'b1;
            end else if (kind_i.partial && res_i.slc_hit) begin
              d.da_pend    = 1'b1;
              d.da_op      = DA_READ_LB;
              d.read_merge = 1'b1;
            end else if (kind_i.partial && res_i.snp_valid) begin
              d.stash_mem = 1'b1;
            end else if (kind_i.partial) begin
              d.mem_pend = 1'b1;
              d.mem_kind = MEM_READ_NODE;
            end
          end else if (kind_i.atomic) begin
            // The operand comes into its own buffer while the old line is fetched into the
            // other. An illegal atomic has no old line and only takes its data.
            step.send_dbid = 1'b1;
            if (res_i.resp_err == ERR_NDERR) begin
              d.atom_skip = 1'b1;
              d.atom_line = 1'b1;
            end else if (res_i.snp_valid) begin
              d.snp_pend = 1'b1;
            end else begin
              step.atom_fetch     = 1'b1;
              step.atom_fetch_src = res_i.dsrc;
            end
          end else if (res_i.snp_valid) begin
            d.lb_need  = !q.lb_valid;
            d.snp_pend = 1'b1;
          end else begin
            step.dispatch = 1'b1;
            step.dispatch_src = res_i.dsrc;
            step.want_complete = res_i.complete_pass;
          end
        end
      end
    end
  end

  assign state_o = d;
  assign step_o  = step;

endmodule
