// Coherence decision of the tag pipeline at P3
//
// From the request class, the SF entry and the SLC lookup we build the tracker's whole plan, the SLC
// and SF updates and the side requests (back-invalidation, write-back queue entry, partition counts).
// The plan is worked out first as if every resource were there; a replay cause found afterwards
// cancels the plan and every side effect, so a replayed pass leaves no trace.
module shn_pipe_decide
  import shn_pkg::*;
(
    input  logic                           dmt_en_i,
    input  logic                           dct_en_i,
    input  logic                           instr_alloc_en_i,
    // Only some fields of the shared structs matter to the decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_pass_req_t                  pass_i,
    input  shn_trk_lock_t                  own_lock_i,
    input  logic           [SLC_SET_W-1:0] slc_set_i,
    input  logic           [ SF_SET_W-1:0] sf_set_i,
    input  logic                           slc_hit_i,
    input  logic           [    WAY_W-1:0] slc_hit_way_i,
    input  shn_tag_entry_t                 slc_hit_entry_i,
    input  logic                           slc_vic_found_i,
    input  logic           [    WAY_W-1:0] slc_vic_way_i,
    input  shn_tag_entry_t                 slc_vic_entry_i,
    input  logic                           sf_hit_i,
    input  logic           [    WAY_W-1:0] sf_way_i,
    input  shn_sf_entry_t                  sf_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           sf_vic_valid_i,
    input  logic                           sf_vic_none_i,
    input  logic           [    WAY_W-1:0] sf_vic_way_i,
    input  logic           [          1:0] vcam_hit_i,
    input  logic                           wbq_hit_i,
    input  logic                           wbq_full_i,
    input  logic           [    WBQ_W-1:0] wbq_idx_i,
    input  logic                           bi_avail_i,
    output shn_pass_res_t                  res_o,
    output logic                           slc_touch_o,
    output logic                           slc_fill_o,
    output logic                           slc_fill_dirty_o,
    output logic                           slc_mark_dirty_o,
    output logic                           sf_upd_valid_o,
    output logic           [    WAY_W-1:0] sf_upd_way_o,
    output shn_sf_entry_t                  sf_upd_entry_o,
    output logic                           bi_valid_o,
    output logic                           wbq_valid_o,
    output logic                           wbq_victim_o,
    output logic                           part_inc_o,
    output logic                           part_dec_o,
    output logic                           excl_set_o,
    output logic                           evict_o,
    output logic                           sf_alloc_o
);

  // Requester as seen by the SF
  logic                 is_cluster;
  logic [N_CLUSTER-1:0] req_bit;
  logic [N_CLUSTER-1:0] others;
  logic                 unique_other;
  logic                 shared_other;

  assign is_cluster   = (pass_i.src_id < NID_W'(N_CLUSTER));
  assign req_bit      = is_cluster ? (N_CLUSTER'(1) << pass_i.src_id[CL_W-1:0]) : '0;
  assign others       = sf_hit_i ? (sf_entry_i.presence & ~req_bit) : '0;
  assign unique_other = sf_hit_i && sf_entry_i.unique_flag && (others != '0);
  assign shared_other = (others != '0) && !unique_other;

  // Plan before replay checks
  shn_pass_res_t             plan;
  logic                      touch;
  logic                      fill;
  logic                      fill_dirty;
  logic                      mark_dirty;
  logic                      sf_write;
  logic          [WAY_W-1:0] sf_way;
  shn_sf_entry_t             sf_entry;
  logic                      need_sf_alloc;
  logic                      need_slc_victim;
  logic                      need_wbq;
  logic                      wbq_victim;
  logic                      part_inc;
  logic                      part_dec;
  logic                      excl_set;
  shn_replay_e               replay;

  always_comb begin
    plan            = '0;
    plan.trk        = pass_i.trk;
    plan.kind       = pass_i.kind;
    plan.slc_set    = slc_set_i;
    plan.sf_set     = sf_set_i;
    plan.grant      = '{pass_dirty: 1'b0, state: ST_I};
    plan.resp_err   = ERR_OK;
    touch           = 1'b0;
    fill            = 1'b0;
    fill_dirty      = 1'b0;
    mark_dirty      = 1'b0;
    sf_write        = 1'b0;
    sf_way          = sf_hit_i ? sf_way_i : sf_vic_way_i;
    sf_entry        = '0;
    need_sf_alloc   = 1'b0;
    need_slc_victim = 1'b0;
    need_wbq        = 1'b0;
    wbq_victim      = 1'b0;
    part_inc        = 1'b0;
    part_dec        = 1'b0;
    excl_set        = 1'b0;

    unique case ({
      pass_i.cls, pass_i.kind == PASS_COMPLETE
    })

      // Reads: ReadShared, ReadClean and their exclusive forms
      {
        CLS_READ, 1'b0
      } : begin
        plan.grant.state = ST_SC;
        plan.resp_err    = pass_i.excl ? ERR_EXOK : ERR_OK;
        excl_set         = pass_i.excl && is_cluster;
        plan.slc_hit     = slc_hit_i;
        plan.slc_dirty   = slc_hit_i && slc_hit_entry_i.dirty;
        plan.slc_lock    = slc_hit_i;
        plan.slc_way     = slc_hit_way_i;

        if (unique_other) begin
          plan.snp_valid     = 1'b1;
          plan.snp_targets   = others;
          plan.snp_fwd       = dct_en_i && $onehot(others);
          plan.snp_op        = plan.snp_fwd ? SNP_SHARED_FWD : SNP_SHARED;
          plan.dsrc          = DSRC_SNOOP;
          plan.dsrc_fallback = slc_hit_i ? DSRC_SLC : (dmt_en_i ? DSRC_MEM_DMT : DSRC_MEM_NODE);
          plan.complete_pass = 1'b1;
        end else if (slc_hit_i) begin
          plan.dsrc = DSRC_SLC;
          touch     = 1'b1;
        end else begin
          if (!shared_other && is_cluster && (pass_i.opcode == REQ_READ_SHARED)) begin
            plan.grant.state = ST_UC;
          end
          if (pass_i.instr && instr_alloc_en_i) begin
            plan.dsrc = DSRC_MEM_NODE;
            if (slc_vic_found_i) begin
              fill            = 1'b1;
              plan.fill       = 1'b1;
              plan.slc_lock   = 1'b1;
              plan.slc_way    = slc_vic_way_i;
              part_inc        = 1'b1;
              need_slc_victim = slc_vic_entry_i.valid;
              part_dec        = slc_vic_entry_i.valid;
              if (slc_vic_entry_i.valid && slc_vic_entry_i.dirty) begin
                plan.evict_dirty = 1'b1;
                need_wbq         = 1'b1;
                wbq_victim       = 1'b1;
              end
            end
          end else begin
            plan.dsrc = dmt_en_i ? DSRC_MEM_DMT : DSRC_MEM_NODE;
          end
        end

        // SF: the requester joins, the unique flag follows the grant
        if (is_cluster) begin
          sf_write             = 1'b1;
          need_sf_alloc        = !sf_hit_i;
          plan.sf_lock         = 1'b1;
          plan.sf_way          = sf_way;
          sf_entry.valid       = 1'b1;
          sf_entry.tag         = shn_sf_tag(pass_i.line);
          sf_entry.presence    = others | req_bit;
          sf_entry.unique_flag = (plan.grant.state == ST_UC);
          sf_entry.nru         = 1'b1;
        end
      end

      // Read completion: keep dirty snoop data in the SLC, or send it to memory
      {
        CLS_READ, 1'b1
      } : begin
        plan.slc_lock = own_lock_i.slc_valid;
        plan.slc_way  = own_lock_i.slc_way;
        plan.sf_lock  = own_lock_i.sf_valid;
        plan.sf_way   = own_lock_i.sf_way;
        plan.slc_hit  = slc_hit_i;
        if (pass_i.data_in_lb && pass_i.data_dirty) begin
          if (slc_hit_i) begin
            plan.fill     = 1'b1;
            plan.slc_lock = 1'b1;
            plan.slc_way  = slc_hit_way_i;
            mark_dirty    = 1'b1;
          end else if (slc_vic_found_i) begin
            fill            = 1'b1;
            fill_dirty      = 1'b1;
            plan.fill       = 1'b1;
            plan.slc_lock   = 1'b1;
            plan.slc_way    = slc_vic_way_i;
            part_inc        = 1'b1;
            need_slc_victim = slc_vic_entry_i.valid;
            part_dec        = slc_vic_entry_i.valid;
            if (slc_vic_entry_i.valid && slc_vic_entry_i.dirty) begin
              plan.evict_dirty = 1'b1;
              need_wbq         = 1'b1;
              wbq_victim       = 1'b1;
            end
          end else begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end
      end

      // Classes not decided here yet pass through with no action
      default: begin
      end
    endcase

    plan.wbq_idx = wbq_idx_i;
  end

  // Replay causes, in order
  logic sf_alloc_full;

  assign sf_alloc_full = need_sf_alloc && sf_vic_valid_i;

  always_comb begin
    replay = RPL_NONE;
    if ((pass_i.kind != PASS_COMPLETE) && wbq_hit_i) begin
      replay = RPL_WBQ_HIT;
    end else if (sf_alloc_full && sf_vic_none_i) begin
      replay = RPL_WAYS_LOCKED;
    end else if ((sf_alloc_full && vcam_hit_i[1]) || (need_slc_victim && vcam_hit_i[0])) begin
      replay = RPL_VICTIM_BUSY;
    end else if (need_wbq && !pass_i.has_lb) begin
      replay = RPL_NO_LB;
    end else if (need_wbq && wbq_full_i) begin
      replay = RPL_WBQ_FULL;
    end else if (sf_alloc_full && !bi_avail_i) begin
      replay = RPL_NO_BI_TRK;
    end
  end

  logic go;

  assign go = (replay == RPL_NONE);

  always_comb begin
    if (go) begin
      res_o = plan;
      res_o.bi_issued = sf_alloc_full;
    end else begin
      res_o        = '0;
      res_o.trk    = pass_i.trk;
      res_o.kind   = pass_i.kind;
      res_o.replay = replay;
    end
  end

  assign slc_touch_o      = go && touch && (slc_hit_entry_i.rrip != 2'd0);
  assign slc_fill_o       = go && fill;
  assign slc_fill_dirty_o = fill_dirty;
  assign slc_mark_dirty_o = go && mark_dirty && !slc_hit_entry_i.dirty;
  assign sf_upd_valid_o   = go && sf_write;
  assign sf_upd_way_o     = sf_way;
  assign sf_upd_entry_o   = sf_entry;
  assign bi_valid_o       = go && sf_alloc_full;
  assign wbq_valid_o      = go && need_wbq;
  assign wbq_victim_o     = wbq_victim;
  assign part_inc_o       = go && part_inc;
  assign part_dec_o       = go && part_dec;
  assign excl_set_o       = go && excl_set;
  assign evict_o          = go && need_slc_victim;
  assign sf_alloc_o       = go && need_sf_alloc;

endmodule
