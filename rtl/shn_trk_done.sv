// Completions of one tracker: snoop summaries, memory and data-array dones, CompAck and write
// data. Each completion clears its wait and sets the commands that follow it.
module shn_trk_done
  import shn_pkg::*;
  import shn_trk_pkg::*;
(
    input  shn_trk_state_t             state_q_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_trk_kind_t              kind_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  shn_trk_state_t             state_i,
    input  shn_trk_step_t              step_i,
    input  logic                       snp_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_snp_done_t              snp_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       mem_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_mem_done_t              mem_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       da_done_valid_i,
    input  logic                       ack_valid_i,
    input  logic                       wdata_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_trk_ev_t                wdata_ev_i,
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
    d = state_i;
    step = step_i;

    // Snoops collected
    if (snp_done_valid_i) begin
      d.snp_wait = 1'b0;
      d.data_poison = snp_done_i.data_poison;
      if (q.info.kind == TRK_BACK_INV || (q.snp_fwd && snp_done_i.fwded)) begin
        // Dirty data stays with the node; the requester, if any, got its copy
        if ((snp_done_i.data_rcvd && snp_done_i.data_dirty) || q.complete) begin
          d.data_in_lb       = snp_done_i.data_rcvd;
          d.data_dirty       = snp_done_i.data_rcvd && snp_done_i.data_dirty;
          d.data_fwded       = q.snp_fwd && snp_done_i.fwded;
          step.want_complete = 1'b1;
        end
      end else if (kind_i.write) begin
        d.data_in_lb = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        d.data_dirty = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        d.old_line_want = 1'b0;
        if (q.old_line_want && !d.data_dirty) begin
          d.da_pend    = 1'b1;
          d.da_op      = DA_READ_LB;
          d.read_merge = 1'b1;
        end
      end else if (kind_i.cmo || (q.info.cls == CLS_DATALESS)) begin
        // Comp of a dataless request follows the last answer; a CMO's waits for memory
        d.data_in_lb       = snp_done_i.data_rcvd;
        d.data_dirty       = snp_done_i.data_rcvd && snp_done_i.data_dirty;
        step.want_complete = q.complete || d.data_dirty;
        if (q.info.cls == CLS_DATALESS || !step.want_complete) begin
          step.send_comp = 1'b1;
        end
      end else if (kind_i.stash && q.stash_sent) begin
        // The target's answer to SnpStash
        d.stash_accepted = snp_done_i.stash_accepted;
        if (snp_done_i.stash_accepted) begin
          d.stash_to_target = 1'b1;
          d.rsp_pend        = 1'b1;
          d.rsp_kind        = RC_COMP_DATA_LB;
          d.rsp_err         = ERR_OK;
        end else begin
          step.want_complete = 1'b1;
        end
      end else if (kind_i.stash) begin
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
          step.send_dbid = 1'b1;
        end
      end else if (kind_i.atomic) begin
        if (snp_done_i.data_rcvd) begin
          d.data_in_lb = 1'b1;
          d.atom_line  = 1'b1;
        end else begin
          step.atom_fetch     = 1'b1;
          step.atom_fetch_src = q.fallback;
        end
      end else if (snp_done_i.data_rcvd) begin
        d.data_in_lb = 1'b1;
        d.data_snooped = 1'b1;
        d.data_dirty = snp_done_i.data_dirty;
        d.rsp_pend = 1'b1;
        d.rsp_kind = RC_COMP_DATA_LB;
        d.rsp_err = q.resp_err;
      end else begin
        step.dispatch = 1'b1;
        step.dispatch_src = q.fallback;
        step.want_complete = q.complete;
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
          if (kind_i.stash) begin
            step.send_dbid = 1'b1;
            if (mem_done_i.err == ERR_NDERR) begin
              d.resp_err = ERR_NDERR;
            end
          end else if (kind_i.atomic) begin
            // An old line read with an error is not used. The buffer keeps each beat's error for
            // CompData, and the done carries the error that AtomicStore's Comp takes.
            d.atom_line = 1'b1;
            if (mem_done_i.err inside {ERR_DERR, ERR_NDERR}) begin
              d.atom_skip = 1'b1;
              d.resp_err  = mem_done_i.err;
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
          // DERR from any write outranks NDERR from another (CleanShared writes twice)
          if (mem_done_i.err == ERR_DERR) begin
            d.resp_err = ERR_DERR;
          end else if ((mem_done_i.err == ERR_NDERR) && (d.resp_err != ERR_DERR)) begin
            d.resp_err = ERR_NDERR;
          end
          if (q.snp_after_mem) begin
            d.snp_after_mem = 1'b0;
            d.lb_need       = 1'b1;
            d.snp_pend      = 1'b1;
          end
          step.send_comp   = q.comp_written || q.comp_placed;
          step.atom_placed = q.atom_placing;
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
            step.send_comp   = q.comp_placed;
            step.atom_placed = q.atom_placing;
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
          end else if (kind_i.atomic) begin
            d.data_in_lb = 1'b1;
            d.atom_line  = 1'b1;
          end
          d.then_write = 1'b0;
          d.then_mem   = 1'b0;
          d.read_merge = 1'b0;
          d.da_leaves  = 1'b0;
          d.da_victim  = 1'b0;
        end
        default: ;
      endcase
    end

    // CompAck
    if (ack_valid_i) begin
      d.ack_wait = 1'b0;
    end

    // Write data in the line buffer, or cancelled
    if (wdata_valid_i) begin
      d.wdata_wait  = 1'b0;
      d.data_poison = wdata_ev_i.poison;
      if (kind_i.copy_back) begin
        d.data_in_lb = wdata_ev_i.ev == EV_WDATA && wdata_ev_i.resp.state != ST_I;
        d.data_dirty = d.data_in_lb
            && (wdata_ev_i.resp.pass_dirty || wdata_ev_i.resp.state == ST_UD);
        if (!kind_i.full_copy_back) begin
          step.want_complete = 1'b1;
        end else begin
          step.want_complete = !d.data_in_lb || (d.data_dirty != kind_i.implied_dirty);
          // What the deciding pass prepared is placed now: the way or memory for valid data,
          // only the dirty victim for data in state I. Clean data or data in state I with no
          // way makes no memory write, so its held queue entry is dropped.
          if (d.data_in_lb && (q.fill || q.mem_queued)) begin
            step.place      = 1'b1;
            step.place_fill = q.fill;
            step.place_swap = q.evict_dirty;
            step.place_mem  = !q.fill && q.mem_queued;
            step.place_drop = !d.data_dirty;
          end else if (!d.data_in_lb) begin
            step.place        = 1'b1;
            step.place_read   = q.fill && q.evict_dirty;
            step.place_leaves = 1'b1;
            step.place_victim = 1'b1;
            step.place_mem    = q.evict_dirty || q.mem_queued;
            step.place_drop   = !q.evict_dirty;
          end
        end
      end else if (kind_i.write) begin
        d.place_want = 1'b1;
        d.cancel = wdata_ev_i.ev == EV_WDATA_CANCEL;
      end else if (kind_i.stash) begin
        // An old line read with NDERR holds no data, so the stash ends as a cancelled one and is
        // not offered. The buffer would otherwise give T the last user's bytes.
        d.stash_data = 1'b1;
        d.cancel     = (wdata_ev_i.ev == EV_WDATA_CANCEL) || (q.resp_err == ERR_NDERR);
      end else if (kind_i.atomic) begin
        d.atom_data = 1'b1;
      end else begin
        d.data_in_lb = wdata_ev_i.ev == EV_WDATA && wdata_ev_i.resp.state != ST_I;
        d.data_dirty = wdata_ev_i.ev == EV_WDATA
            && (wdata_ev_i.resp.pass_dirty || wdata_ev_i.resp.state == ST_UD);
        step.want_complete = 1'b1;
      end
    end
  end

  assign state_o = d;
  assign step_o  = step;

endmodule
