// Later steps of one tracker: the placement of a write's new line, the fill after a read's data
// has left, the offer of a stashing write's line and the atomic's steps around the ALU.
module shn_trk_steps
  import shn_pkg::*;
  import shn_trk_pkg::*;
(
    input  shn_trk_state_t             state_q_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_trk_kind_t              kind_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  shn_trk_state_t             state_i,
    input  shn_trk_step_t              step_i,
    input  logic                       rsp_done_valid_i,
    input  logic                       alu_gnt_i,
    input  logic                       alu_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_atom_done_t             alu_done_i,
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
  shn_mem_kind_e  write_kind;

  // A partial write with nothing to merge goes to memory with its own byte enables
  assign write_kind = (kind_i.partial && !q.data_in_lb) ? MEM_WRITE_PTL : MEM_WRITE;

  assign q = state_q_i;

  always_comb begin
    d = state_i;
    step = step_i;

    // The write data, every snoop answer and the old line are in: place the new line. After
    // WriteDataCancel a completing pass decides what the snoop data and the dirty bit become.
    if (q.place_want && !q.snp_pend && !q.snp_wait && !q.old_line_want && !q.da_pend
        && !q.da_wait) begin
      d.place_want = 1'b0;
      if (q.cancel) begin
        step.want_complete = 1'b1;
      end else begin
        d.comp_placed   = 1'b1;
        step.place      = 1'b1;
        step.place_fill = q.fill;
        step.place_mem  = !q.fill && q.mem_queued;
        step.place_kind = write_kind;
      end
    end

    // Response sent
    if (rsp_done_valid_i) begin
      d.rsp_wait = 1'b0;
      step.after_data = !kind_i.atomic && !kind_i.stash
          && q.rsp_kind inside {RC_COMP_DATA_LB, RC_COMP_DATA_ERR};
      // The target has the line: it acknowledges, R gets Comp, and the SLC copy goes
      if (q.stash_to_target) begin
        d.stash_to_target  = 1'b0;
        d.ack_wait         = 1'b1;
        step.send_comp     = 1'b1;
        step.want_complete = 1'b1;
      end
    end

    // A fill whose memory data has an error leaves the SLC, and only its dirty victim is written
    if (step.after_data) begin
      if (q.data_dirty || q.complete) begin
        step.want_complete = 1'b1;
      end else if (q.fill && !q.lock.slc_valid) begin
        // An instruction fill with good data takes its way in a completing pass
        step.want_complete = q.lb_valid && !q.fill_bad;
      end else if (q.fill && q.lb_valid && q.fill_bad) begin
        step.want_complete = 1'b1;
        d.data_in_lb       = 1'b0;
        step.place         = q.evict_dirty;
        step.place_read    = 1'b1;
        step.place_leaves  = 1'b1;
        step.place_victim  = 1'b1;
        step.place_mem     = 1'b1;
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
        step.want_complete = 1'b1;
      end else begin
        d.data_in_lb  = 1'b1;
        d.data_dirty  = 1'b1;
        d.snp_pend    = 1'b1;
        d.snp_op      = SNP_STASH;
        d.snp_targets = N_CLUSTER'(1) << q.info.req.stash_nid[CL_W-1:0];
        d.snp_fwd     = 1'b0;
      end
    end

    // Atomics: the old line and the operand are both in, so the ALU runs, or the atomic is refused
    if (kind_i.atomic && d.atom_line && d.atom_data) begin
      d.atom_line      = 1'b0;
      d.atom_data      = 1'b0;
      d.atom_pend      = !d.atom_skip;
      step.atom_refuse = d.atom_skip;
    end
    if (alu_gnt_i) begin
      d.atom_pend = 1'b0;
      d.atom_wait = 1'b1;
    end

    // The ALU wrote the new line over the old one and, except for AtomicStore, copied the old line
    // into the operand's buffer. The new line is placed by a completing pass.
    if (alu_done_valid_i) begin
      d.atom_wait = 1'b0;
      if (alu_done_i.illegal) begin
        d.resp_err       = ERR_NDERR;
        d.alt_free       = 1'b1;
        step.atom_refuse = 1'b1;
      end else begin
        d.alt_free         = kind_i.atomic_store;
        d.data_in_lb       = 1'b1;
        d.data_dirty       = 1'b1;
        step.want_complete = 1'b1;
      end
    end

    if (step.atom_fetch) begin
      unique case (step.atom_fetch_src)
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
    if (step.atom_placed) begin
      d.atom_placing = 1'b0;
      if (kind_i.atomic_store) begin
        step.send_comp = 1'b1;
      end else if (d.resp_err == ERR_NDERR) begin
        d.alt_free       = 1'b1;
        step.atom_refuse = 1'b1;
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

    // After a memory read error the old line's buffer goes back as it came, with DERR marking
    // that each beat carries its own error. An illegal atomic holds no old line.
    if (step.atom_refuse && kind_i.atomic_store) begin
      step.send_comp = 1'b1;
      d.alt_free     = d.alt_valid;
    end else if (step.atom_refuse && d.atom_skip && d.alt_valid) begin
      d.alt_free = 1'b1;
      d.rsp_pend = 1'b1;
      d.rsp_kind = RC_COMP_DATA_LB;
      d.rsp_err  = ERR_DERR;
    end else if (step.atom_refuse) begin
      d.rsp_pend = 1'b1;
      d.rsp_kind = RC_COMP_DATA_ERR;
      d.rsp_err  = ERR_NDERR;
    end
  end

  assign state_o = d;
  assign step_o  = step;

endmodule
