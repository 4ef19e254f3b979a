// Last steps of one tracker: the start of a data path to the requester, the placement of the
// line buffer's data, Comp and DBIDResp, and the request for a completing pass.
module shn_trk_place
  import shn_pkg::*;
  import shn_trk_pkg::*;
(
    input  shn_trk_state_t             state_q_i,
    input  shn_trk_state_t             state_i,
    input  shn_trk_step_t              step_i,
    output shn_trk_state_t             state_o
);

  // Only some fields of the state and steps matter here
  /* verilator lint_off UNUSEDSIGNAL */
  shn_trk_state_t q;
  shn_trk_step_t  step;
  /* verilator lint_on UNUSEDSIGNAL */
  shn_trk_state_t d;

  assign q = state_q_i;

  always_comb begin
    d = state_i;
    step = step_i;

    // Data path to the requester
    if (step.dispatch) begin
      unique case (step.dispatch_src)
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
        default: step.send_comp = 1'b1;
      endcase
    end

    // Placement
    if (step.place) begin
      d.data_placed = d.data_placed || step.place_fill;
      if (step.place_read) begin
        d.da_pend       = 1'b1;
        d.da_op         = DA_READ_LB;
        d.da_leaves     = step.place_leaves;
        d.da_victim     = step.place_victim;
        d.then_write    = step.place_fill;
        d.then_mem      = step.place_mem;
        d.then_mem_kind = step.place_kind;
      end else if (step.place_fill) begin
        d.da_pend = 1'b1;
        d.da_op   = step.place_swap ? DA_SWAP_LB : DA_WRITE_LB;
        // The same data can go to the SLC line and then to memory (CleanShared)
        if (!step.place_swap && step.place_mem) begin
          d.then_mem      = 1'b1;
          d.then_mem_kind = step.place_kind;
        end
      end else if (step.place_mem) begin
        d.mem_pend = 1'b1;
        d.mem_kind = step.place_kind;
        d.mem_drop = step.place_drop;
      end
    end

    // Responses
    if (step.send_comp) begin
      d.rsp_pend = 1'b1;
      d.rsp_kind = RC_COMP;
      d.rsp_err  = d.resp_err;
    end
    if (step.send_dbid) begin
      d.rsp_pend   = 1'b1;
      d.rsp_kind   = RC_DBID;
      d.rsp_err    = ERR_OK;
      d.wdata_wait = 1'b1;
    end

    // A completing pass holds a line buffer, so it can take a write-back queue entry
    if (step.want_complete) begin
      d.pass_want = 1'b1;
      d.pass_kind = PASS_COMPLETE;
      d.lb_need   = !d.lb_valid;
    end
  end

  assign state_o = d;

endmodule
