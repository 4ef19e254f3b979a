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
    input  logic           [SLC_SET_W-1:0] slc_set_i,
    input  logic           [ SF_SET_W-1:0] sf_set_i,
    input  logic                           slc_hit_i,
    input  logic           [    WAY_W-1:0] slc_hit_way_i,
    input  logic                           slc_vic_found_i,
    input  logic           [    WAY_W-1:0] slc_vic_way_i,
    input  logic                           slc_vic_shut_i,
    input  logic                           sf_hit_i,
    input  logic           [    WAY_W-1:0] sf_way_i,
    // Only some fields of the shared structs matter to the decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_pass_req_t                  pass_i,
    input  shn_trk_lock_t                  own_lock_i,
    input  shn_tag_entry_t                 slc_hit_entry_i,
    input  shn_tag_entry_t                 slc_vic_entry_i,
    input  shn_sf_entry_t                  sf_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           sf_all_used_i,
    input  logic                           sf_vic_valid_i,
    input  logic                           sf_vic_none_i,
    input  logic           [    WAY_W-1:0] sf_vic_way_i,
    input  logic           [          1:0] vcam_hit_i,
    input  logic                           demoted_i,
    input  logic                           wbq_hit_i,
    input  logic                           wbq_full_i,
    input  logic           [    WBQ_W-1:0] wbq_idx_i,
    input  logic                           bi_avail_i,
    input  logic                           excl_pass_i,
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
    output logic                           slc_discard_o,
    output logic                           excl_set_o,
    output logic                           excl_clear_o,
    output logic                           evict_o,
    output logic                           sf_alloc_o
);

  // Requester as seen by the SF
  logic                 is_cluster;
  logic [N_CLUSTER-1:0] req_bit;
  logic [N_CLUSTER-1:0] others;
  logic                 unique_other;
  logic                 shared_other;
  logic                 r_present;

  assign is_cluster   = (pass_i.src_id < NID_W'(N_CLUSTER));
  assign req_bit      = is_cluster ? (N_CLUSTER'(1) << pass_i.src_id[CL_W-1:0]) : '0;
  assign others       = sf_hit_i ? (sf_entry_i.presence & ~req_bit) : '0;
  assign unique_other = sf_hit_i && sf_entry_i.unique_flag && (others != '0);
  assign shared_other = (others != '0) && !unique_other;
  assign r_present    = sf_hit_i && ((sf_entry_i.presence & req_bit) != '0);

  // Exactly one other holder
  logic one_other;
  assign one_other = (others != '0) && ((others & (others - 1'b1)) == '0);

  // Row of the decision table: class, SF state and SLC state as the requester sees them
  typedef enum logic [1:0] {
    SFS_NONE   = 2'd0,
    SFS_SHARED = 2'd1,
    SFS_UNIQUE = 2'd2
  } sf_state_e;

  typedef enum logic [1:0] {
    SLCS_MISS  = 2'd0,
    SLCS_CLEAN = 2'd1,
    SLCS_DIRTY = 2'd2
  } slc_state_e;

  shn_req_cls_e                 table_cls;
  sf_state_e                    sf_state;
  slc_state_e                   slc_state;
  logic                         complete;
  logic                         full_copy_back;
  logic                         implied_dirty;
  logic                         full_write;
  logic                         stash_write;
  logic         [N_CLUSTER-1:0] stash_bit;
  shn_snp_op_e                  stash_snoop;
  // The cluster that becomes the only holder: the requester, or a stash target
  logic         [N_CLUSTER-1:0] owner_bit;
  logic         [N_CLUSTER-1:0] present;
  shn_dsrc_e                    home_node_src;
  shn_dsrc_e                    mem_src;
  shn_dsrc_e                    home_src;

  assign table_cls = shn_served_cls(pass_i.cls, pass_i.src_id);

  assign sf_state = unique_other ? SFS_UNIQUE : (shared_other ? SFS_SHARED : SFS_NONE);
  assign slc_state = !slc_hit_i ? SLCS_MISS : (slc_hit_entry_i.dirty ? SLCS_DIRTY : SLCS_CLEAN);
  assign complete = (pass_i.kind == PASS_COMPLETE);
  assign full_copy_back = (pass_i.opcode != REQ_WRITE_BACK_PTL);
  assign full_write = pass_i.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_FULL};
  assign implied_dirty = (pass_i.opcode != REQ_WRITE_EVICT_FULL);
  assign stash_write = pass_i.opcode inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH};
  assign stash_bit = N_CLUSTER'(1) << pass_i.stash_target;
  assign stash_snoop = (pass_i.opcode == REQ_WRITE_UNIQUE_FULL_STASH) ? SNP_MAKE_INVALID
                                                                     : SNP_CLEAN_INVALID;
  assign present = sf_hit_i ? sf_entry_i.presence : '0;
  assign home_node_src = slc_hit_i ? DSRC_SLC : DSRC_MEM_NODE;
  assign mem_src = dmt_en_i ? DSRC_MEM_DMT : DSRC_MEM_NODE;
  assign home_src = slc_hit_i ? DSRC_SLC : mem_src;

  // Classes whose deciding pass reads the SF
  logic sf_reader;

  assign sf_reader = !(table_cls inside {CLS_READ_NOSNP, CLS_WRITE_NOSNP, CLS_BACK_INV, CLS_FLUSH,
                                         CLS_ILLEGAL})
                   && !((table_cls == CLS_ATOMIC) && !pass_i.atomic_legal);

  // What the SLC keeps of the line buffer's data
  typedef enum logic [1:0] {
    KEEP_NONE  = 2'd0,
    KEEP_CLEAN = 2'd1,
    KEEP_DIRTY = 2'd2
  } keep_e;

  // A completing pass whose victim is the line of a live tracker takes the no-candidate path
  // instead of replaying. That tracker may be waiting for a line buffer the completing pass holds.
  logic vic_usable;

  assign vic_usable = slc_vic_found_i && !(complete && slc_vic_entry_i.valid && vcam_hit_i[0]);

  // Plan before replay checks
  shn_pass_res_t             plan;
  keep_e                     keep;
  logic                      touch;
  logic                      fill;
  logic                      fill_dirty;
  logic                      mark_dirty;
  logic                      sf_write;
  logic                      sf_remove;
  logic                      sf_touch;
  logic          [WAY_W-1:0] sf_way;
  shn_sf_entry_t             sf_entry;
  logic                      need_sf_alloc;
  logic                      need_slc_victim;
  logic                      need_wbq;
  logic                      wbq_victim;
  logic                      part_inc;
  logic                      part_dec;
  logic                      excl_set;
  logic                      excl_clear;
  logic                      discard;
  logic                      drop;
  logic                      clean;
  logic                      sf_own;
  logic                      sf_clear;
  shn_replay_e               replay;

  always_comb begin
    plan            = '0;
    plan.trk        = pass_i.trk;
    plan.kind       = pass_i.kind;
    plan.slc_set    = slc_set_i;
    plan.sf_set     = sf_set_i;
    plan.grant      = '{pass_dirty: 1'b0, state: ST_I};
    plan.resp_err   = ERR_OK;
    plan.slc_hit    = slc_hit_i;
    plan.slc_dirty  = slc_hit_i && slc_hit_entry_i.dirty;
    keep            = KEEP_NONE;
    touch           = 1'b0;
    fill            = 1'b0;
    fill_dirty      = 1'b0;
    mark_dirty      = 1'b0;
    sf_write        = 1'b0;
    sf_remove       = 1'b0;
    sf_touch        = 1'b0;
    sf_way          = sf_hit_i ? sf_way_i : sf_vic_way_i;
    sf_entry        = '0;
    need_sf_alloc   = 1'b0;
    need_slc_victim = 1'b0;
    need_wbq        = 1'b0;
    wbq_victim      = 1'b0;
    part_inc        = 1'b0;
    part_dec        = 1'b0;
    excl_set        = 1'b0;
    excl_clear      = 1'b0;
    discard         = 1'b0;
    drop            = 1'b0;
    clean           = 1'b0;
    sf_own          = 1'b0;
    owner_bit       = req_bit;
    sf_clear        = 1'b0;

    // A completing pass keeps the locks of the deciding pass
    if (complete) begin
      plan.slc_lock = own_lock_i.slc_valid;
      plan.slc_way  = own_lock_i.slc_way;
      plan.sf_lock  = own_lock_i.sf_valid;
      plan.sf_way   = own_lock_i.sf_way;
    end

    unique case (table_cls)

      // ReadShared, ReadClean and their exclusive forms from a cluster
      CLS_READ: begin
        if (!complete) begin
          plan.grant.state = ST_SC;
          plan.resp_err    = pass_i.excl ? ERR_EXOK : ERR_OK;
          excl_set         = pass_i.excl;
          plan.slc_lock    = slc_hit_i;
          plan.slc_way     = slc_hit_way_i;
          unique case (sf_state)
            SFS_UNIQUE: begin
              // Forwarded data cannot carry EXOK, so an exclusive read takes the plain snoop
              plan.snp_valid     = 1'b1;
              plan.snp_targets   = others;
              plan.snp_fwd       = dct_en_i && !pass_i.excl && one_other;
              plan.snp_op        = plan.snp_fwd ? SNP_SHARED_FWD : SNP_SHARED;
              plan.dsrc          = DSRC_SNOOP;
              plan.dsrc_fallback = home_src;
              plan.complete_pass = 1'b1;
            end
            default: begin
              unique case (slc_state)
                SLCS_MISS: begin
                  if (pass_i.instr && instr_alloc_en_i) begin
                    // The way is chosen when the data is in, so a group that starts going down
                    // while memory answers never receives the line
                    plan.dsrc = DSRC_MEM_NODE;
                    plan.fill = 1'b1;
                  end else begin
                    plan.dsrc = mem_src;
                    if ((sf_state == SFS_NONE) && (pass_i.opcode == REQ_READ_SHARED)) begin
                      plan.grant.state = ST_UC;
                    end
                  end
                end
                default: begin
                  plan.dsrc = DSRC_SLC;
                  touch     = 1'b1;
                end
              endcase
            end
          endcase
          sf_write             = 1'b1;
          need_sf_alloc        = !sf_hit_i;
          sf_entry.valid       = 1'b1;
          sf_entry.tag         = shn_sf_tag(pass_i.line);
          sf_entry.presence    = others | req_bit;
          sf_entry.unique_flag = (plan.grant.state == ST_UC);
          sf_entry.nru         = 1'b1;
          // A UC grant lets R write without another request, so no other monitor may survive it
          excl_clear           = (plan.grant.state == ST_UC);
        end else if (pass_i.data_in_lb && pass_i.data_dirty) begin
          // Dirty data of the unique holder stays with the node
          keep = KEEP_DIRTY;
        end else if (pass_i.data_in_lb && pass_i.fill_unplaced) begin
          keep = KEEP_CLEAN;
        end else if (!pass_i.data_in_lb && slc_hit_i && !pass_i.prior_hit) begin
          // An instruction fill whose memory data came back with an error
          discard = 1'b1;
        end
      end

      // ReadOnce, and the coherent reads of an I/O requester
      CLS_READ_ONCE: begin
        if (!complete) begin
          plan.slc_lock = slc_hit_i;
          plan.slc_way  = slc_hit_way_i;
          plan.sf_lock  = sf_hit_i;
          plan.sf_way   = sf_way_i;
          sf_touch      = 1'b1;
          unique case (sf_state)
            SFS_UNIQUE: begin
              plan.snp_valid     = 1'b1;
              plan.snp_targets   = others;
              plan.snp_op        = SNP_ONCE;
              plan.dsrc          = DSRC_SNOOP;
              plan.dsrc_fallback = home_src;
            end
            default: begin
              plan.dsrc = home_src;
              touch     = slc_hit_i;
            end
          endcase
        end
      end

      CLS_READ_NOSNP: begin
        if (!complete) begin
          plan.slc_lock = slc_hit_i;
          plan.slc_way  = slc_hit_way_i;
          plan.dsrc     = home_src;
          touch         = slc_hit_i;
        end
      end

      // MakeUnique: the others are invalidated, the SLC copy is discarded unwritten
      CLS_DATALESS: begin
        if (!complete && (pass_i.opcode == REQ_MAKE_UNIQUE)) begin
          plan.grant.state = ST_UC;
          plan.snp_valid   = (others != '0);
          plan.snp_op      = SNP_MAKE_INVALID;
          plan.snp_targets = others;
          discard          = slc_hit_i;
          excl_clear       = 1'b1;
          sf_own           = 1'b1;
        end else if (!complete && !r_present) begin
          // CleanUnique from a cluster that lost the line: Comp I, nothing changes
          plan.grant.state = ST_I;
        end else if (!complete && pass_i.excl && !excl_pass_i) begin
          // Exclusive CleanUnique whose monitor no longer holds the line
          plan.grant.state = ST_SC;
        end else if (!complete) begin
          // CleanUnique: the SLC copy is dropped, a dirty one once the snoops are in
          plan.grant.state   = ST_UC;
          plan.resp_err      = pass_i.excl ? ERR_EXOK : ERR_OK;
          plan.snp_valid     = (others != '0);
          plan.snp_op        = SNP_CLEAN_INVALID;
          plan.snp_targets   = others;
          plan.slc_lock      = slc_hit_i;
          plan.slc_way       = slc_hit_way_i;
          plan.complete_pass = (slc_state == SLCS_DIRTY);
          discard            = (slc_state == SLCS_CLEAN);
          excl_clear         = 1'b1;
          sf_own             = 1'b1;
        end else if (pass_i.opcode == REQ_CLEAN_UNIQUE) begin
          // Dirty snoop data goes to memory and is newer than any SLC copy
          if (pass_i.data_in_lb && pass_i.data_dirty) begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
            discard        = slc_hit_i;
          end else begin
            drop = slc_hit_i;
          end
        end
      end

      // ReadUnique from a cluster
      CLS_READ_UNIQUE: begin
        if (!complete) begin
          plan.grant.state = (slc_state == SLCS_DIRTY) ? ST_UD : ST_UC;
          plan.slc_lock    = slc_hit_i;
          plan.slc_way     = slc_hit_way_i;
          excl_clear       = 1'b1;
          sf_own           = 1'b1;
          unique case (sf_state)
            SFS_NONE: begin
              plan.dsrc = home_src;
              discard   = slc_hit_i;
            end
            default: begin
              // The grant is the one for home data; snoop data brings its own state
              plan.snp_valid     = 1'b1;
              plan.snp_targets   = others;
              plan.snp_fwd       = dct_en_i && (sf_state == SFS_UNIQUE) && one_other;
              plan.snp_op        = plan.snp_fwd ? SNP_UNIQUE_FWD : SNP_UNIQUE;
              plan.dsrc          = DSRC_SNOOP;
              plan.dsrc_fallback = home_src;
              plan.complete_pass = (slc_state == SLCS_DIRTY);
              discard            = (slc_state == SLCS_CLEAN);
            end
          endcase
        end else if (slc_hit_i) begin
          // A dirty SLC copy goes to memory when a snoop sent or forwarded the data
          // The forwarded line is as new as a dirty SLC copy, and only memory can keep it now
          if (pass_i.data_in_lb || pass_i.data_fwded) begin
            drop = 1'b1;
          end else begin
            discard = 1'b1;
          end
        end
      end

      CLS_EVICT: begin
        sf_remove = !complete;
        sf_touch  = !complete;
      end

      // The deciding pass places the line as the request implies; the completing pass only runs
      // when the data says otherwise
      CLS_COPY_BACK: begin
        if (!complete) begin
          sf_remove = (pass_i.opcode != REQ_WRITE_CLEAN_FULL);
          if (!full_copy_back) begin
            // The hit way stays locked until the merge, so that no flush writes it back between
            // the passes
            plan.slc_lock      = slc_hit_i;
            plan.slc_way       = slc_hit_way_i;
            plan.complete_pass = 1'b1;
          end else if (slc_hit_i) begin
            // Clean data never replaces a dirty line
            plan.slc_lock = 1'b1;
            plan.slc_way  = slc_hit_way_i;
            plan.fill     = implied_dirty || (slc_state == SLCS_CLEAN);
            mark_dirty    = implied_dirty;
          end else if (slc_vic_found_i) begin
            fill       = 1'b1;
            fill_dirty = implied_dirty;
          end else if (implied_dirty) begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end else if (!full_copy_back) begin
          if (pass_i.data_in_lb && slc_hit_i) begin
            plan.fill      = 1'b1;
            plan.slc_to_lb = 1'b1;
            plan.slc_lock  = 1'b1;
            plan.slc_way   = slc_hit_way_i;
            mark_dirty     = 1'b1;
          end else if (pass_i.data_in_lb) begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end else if (!pass_i.data_in_lb) begin
          // Data in state I: an allocated way goes, a kept one gets its old dirty bit back
          discard = slc_hit_i && !pass_i.prior_hit;
          clean   = slc_hit_i && pass_i.prior_hit && !pass_i.prior_dirty;
        end else if (pass_i.data_dirty) begin
          if (slc_hit_i) begin
            plan.fill     = !pass_i.data_placed;
            plan.slc_lock = 1'b1;
            plan.slc_way  = slc_hit_way_i;
            mark_dirty    = 1'b1;
          end else begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end else begin
          clean = slc_hit_i && !pass_i.prior_dirty;
        end
      end

      // Dirty data of a back-invalidated line goes to memory
      // Dirty data of a back-invalidated line updates the SLC copy, which may be an older one left
      // by WriteCleanFull, or else goes to memory
      CLS_BACK_INV: begin
        if (complete && pass_i.data_in_lb && pass_i.data_dirty) begin
          if (slc_hit_i) begin
            plan.fill     = 1'b1;
            plan.slc_lock = 1'b1;
            plan.slc_way  = slc_hit_way_i;
            mark_dirty    = 1'b1;
          end else begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end
      end

      // WriteUnique and WriteNoSnp: a hit keeps its way and turns dirty, a miss queues the memory
      // write. Only WriteDataCancel takes a completing pass.
      CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP: begin
        if (!complete && stash_write) begin
          // Stashing write: every copy goes, and the SF names the target alone from now on
          plan.slc_lock      = slc_hit_i;
          plan.slc_way       = slc_hit_way_i;
          plan.snp_valid     = (present != '0);
          plan.snp_op        = stash_snoop;
          plan.snp_targets   = present;
          plan.complete_pass = 1'b1;
          excl_clear         = 1'b1;
          sf_own             = 1'b1;
          owner_bit          = N_CLUSTER'(1) << pass_i.stash_target;
        end else if (complete && stash_write) begin
          // The target took the line, or the node keeps it and the target leaves the entry
          if (pass_i.stash_accepted) begin
            discard = slc_hit_i;
          end else begin
            // Only the target's bit goes. The deciding pass left the target alone in the entry,
            // so the entry is normally invalidated here.
            sf_write     = sf_hit_i;
            plan.sf_lock = sf_hit_i;
            plan.sf_way  = sf_way_i;
            if ((present & ~stash_bit) != '0) begin
              sf_entry             = sf_entry_i;
              sf_entry.presence    = present & ~stash_bit;
              sf_entry.unique_flag = 1'b0;
            end
            if (pass_i.data_in_lb) begin
              keep = KEEP_DIRTY;
            end
          end
        end else if (!complete && !stash_write) begin
          plan.slc_lock = slc_hit_i;
          plan.slc_way  = slc_hit_way_i;
          excl_clear    = 1'b1;
          if (slc_hit_i) begin
            plan.fill  = 1'b1;
            mark_dirty = 1'b1;
          end else begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
          if (table_cls == CLS_WRITE_UNIQUE) begin
            plan.snp_valid   = (present != '0);
            plan.snp_op      = full_write ? SNP_MAKE_INVALID : SNP_CLEAN_INVALID;
            plan.snp_targets = present;
            sf_clear         = 1'b1;
          end
        end else if (complete && slc_hit_i) begin
          if (pass_i.data_in_lb && pass_i.data_dirty) begin
            plan.fill     = 1'b1;
            plan.slc_lock = 1'b1;
            plan.slc_way  = slc_hit_way_i;
          end else begin
            clean = !pass_i.prior_dirty;
          end
        end
      end

      // CMOs: dirty data goes to memory, and the tracker holds Comp until memory has it
      CLS_CMO: begin
        if (!complete && (pass_i.opcode == REQ_CLEAN_SHARED)) begin
          sf_touch      = 1'b1;
          plan.slc_lock = slc_hit_i;
          plan.slc_way  = slc_hit_way_i;
          if (sf_hit_i && sf_entry_i.unique_flag && (present != '0)) begin
            plan.snp_valid   = 1'b1;
            plan.snp_op      = SNP_CLEAN_SHARED;
            plan.snp_targets = present;
          end
          // A dirty SLC line goes to memory at once, also when a unique holder is snooped
          if (slc_state == SLCS_DIRTY) begin
            clean          = 1'b1;
            plan.slc_to_lb = 1'b1;
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end else if (complete && (pass_i.opcode == REQ_CLEAN_SHARED)) begin
          // Dirty snoop data is newer than the SLC line, which only turns clean
          clean = (slc_state == SLCS_DIRTY);
          if (pass_i.data_in_lb && pass_i.data_dirty) begin
            // The holder's data also replaces an SLC copy, which stays clean
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
            if (slc_hit_i) begin
              plan.fill     = 1'b1;
              plan.slc_lock = 1'b1;
              plan.slc_way  = slc_hit_way_i;
            end
          end else if (slc_state == SLCS_DIRTY) begin
            plan.slc_to_lb = 1'b1;
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
          end
        end else if (!complete && (pass_i.opcode == REQ_MAKE_INVALID)) begin
          plan.snp_valid   = (present != '0);
          plan.snp_op      = SNP_MAKE_INVALID;
          plan.snp_targets = present;
          sf_clear         = 1'b1;
          discard          = slc_hit_i;
        end else if (!complete && (pass_i.opcode == REQ_CLEAN_INVALID)) begin
          plan.snp_valid   = (present != '0);
          plan.snp_op      = SNP_CLEAN_INVALID;
          plan.snp_targets = present;
          plan.slc_lock    = slc_hit_i;
          plan.slc_way     = slc_hit_way_i;
          sf_clear         = 1'b1;
          discard          = (slc_state == SLCS_CLEAN);
          if (present == '0) begin
            drop = (slc_state == SLCS_DIRTY);
          end else begin
            plan.complete_pass = (slc_state == SLCS_DIRTY);
          end
        end else if (complete && (pass_i.opcode == REQ_CLEAN_INVALID)) begin
          if (pass_i.data_in_lb && pass_i.data_dirty) begin
            plan.mem_write = 1'b1;
            need_wbq       = 1'b1;
            discard        = slc_hit_i;
          end else begin
            drop = slc_hit_i;
          end
        end
      end

      // Flush of a closing way group: the line leaves the SLC, a dirty one through memory
      CLS_FLUSH: begin
        if (!complete) begin
          drop = slc_hit_i;
        end
      end

      // Atomics: every copy is invalidated, and the result stays with the node as dirty data
      CLS_ATOMIC: begin
        if (!complete && !pass_i.atomic_legal) begin
          // An illegal atomic changes nothing; its data is taken and answered with NDERR
          plan.resp_err = ERR_NDERR;
        end else if (!complete) begin
          plan.snp_valid     = (present != '0);
          plan.snp_op        = SNP_UNIQUE;
          plan.snp_targets   = present;
          plan.dsrc          = (present != '0) ? DSRC_SNOOP : home_node_src;
          plan.dsrc_fallback = home_node_src;
          plan.slc_lock      = slc_hit_i;
          plan.slc_way       = slc_hit_way_i;
          plan.complete_pass = 1'b1;
          excl_clear         = 1'b1;
          sf_clear           = 1'b1;
        end else if (pass_i.data_in_lb) begin
          keep = KEEP_DIRTY;
        end
      end

      // The other classes take no action in this pipeline
      default: ;
    endcase

    // Every holder is snooped out and the entry invalidated
    if (sf_clear && sf_hit_i) begin
      sf_write     = 1'b1;
      plan.sf_lock = 1'b1;
      plan.sf_way  = sf_way_i;
    end

    // The requester becomes the only holder, unique
    if (sf_own) begin
      sf_write             = 1'b1;
      need_sf_alloc        = !sf_hit_i;
      sf_entry.valid       = 1'b1;
      sf_entry.tag         = shn_sf_tag(pass_i.line);
      sf_entry.presence    = owner_bit;
      sf_entry.unique_flag = 1'b1;
      sf_entry.nru         = 1'b1;
    end

    // The tag is dropped, and a dirty line is copied into the line buffer and written to memory
    if (drop) begin
      discard       = 1'b1;
      plan.slc_lock = 1'b1;
      plan.slc_way  = slc_hit_way_i;
      if (slc_state == SLCS_DIRTY) begin
        plan.slc_to_lb = 1'b1;
        plan.mem_write = 1'b1;
        need_wbq       = 1'b1;
      end
    end

    plan.slc_clean = clean;

    // The requester leaves the SF entry; an entry left empty is invalidated
    if (sf_remove && sf_hit_i && ((sf_entry_i.presence & req_bit) != '0)) begin
      sf_write     = 1'b1;
      plan.sf_lock = 1'b1;
      plan.sf_way  = sf_way_i;
      if (others != '0) begin
        sf_entry.valid    = 1'b1;
        sf_entry.tag      = sf_entry_i.tag;
        sf_entry.presence = others;
        sf_entry.nru      = 1'b1;
      end
    end else if ((sf_touch || (!complete && (!sf_entry_i.nru || sf_all_used_i)
                               && !(pass_i.cls inside {CLS_READ_NOSNP, CLS_WRITE_NOSNP, CLS_BACK_INV, CLS_FLUSH})
                               && !((pass_i.cls == CLS_ATOMIC) && !pass_i.atomic_legal)))
                 && sf_hit_i && !sf_write) begin
      // A coherent deciding pass that finds the line marks its entry used, even when it leaves the
      // entry alone otherwise (a copy-back or CleanUnique from a cluster not in it). A set bit is
      // written again when every valid entry has it (an invalidation took the last clear one),
      // because the write is what clears the other bits. The touching classes always write.
      sf_write     = 1'b1;
      plan.sf_lock = 1'b1;
      plan.sf_way  = sf_way_i;
      sf_entry     = sf_entry_i;
      sf_entry.nru = 1'b1;
    end
    if (sf_write && !sf_remove) begin
      plan.sf_lock = 1'b1;
      plan.sf_way  = sf_way;
    end

    // A coherent deciding pass locks the entry it found, also where it leaves the entry unwritten
    if (!complete && sf_hit_i && sf_reader) begin
      plan.sf_lock = 1'b1;
      plan.sf_way  = sf_way_i;
    end

    // Data kept in the SLC: the line's own way on a hit, else a victim, else memory if dirty
    unique case (keep)
      KEEP_DIRTY: begin
        if (slc_hit_i) begin
          plan.fill     = 1'b1;
          plan.slc_lock = 1'b1;
          plan.slc_way  = slc_hit_way_i;
          mark_dirty    = 1'b1;
        end else if (vic_usable) begin
          fill       = 1'b1;
          fill_dirty = 1'b1;
        end else begin
          plan.mem_write = 1'b1;
          need_wbq       = 1'b1;
        end
      end
      KEEP_CLEAN: begin
        if (slc_hit_i) begin
          // Clean data leaves a dirty line as it is
          plan.fill     = !slc_hit_entry_i.dirty;
          plan.slc_lock = 1'b1;
          plan.slc_way  = slc_hit_way_i;
        end else if (vic_usable) begin
          fill = 1'b1;
        end
      end
      default: ;
    endcase

    if (fill) begin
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

    plan.wbq_idx = wbq_idx_i;
  end

  // Replay causes, in order
  logic sf_alloc_full;

  assign sf_alloc_full = need_sf_alloc && sf_vic_valid_i;

  // A back-invalidation has no deciding pass, so its line can still have a write-back queue entry
  // when it completes (an SLC victim taken in the tracker's allocation cycle, for example). Its
  // dirty data waits for that entry to retire, because the queue sends ready entries in any order.
  logic bi_dirty;

  assign bi_dirty = complete && (pass_i.cls == CLS_BACK_INV) && pass_i.data_in_lb
                  && pass_i.data_dirty;

  // A pass of a tracker that a back-invalidation displaced from the head of its line is replayed,
  // because the back-invalidation must act on the line first
  always_comb begin
    replay = RPL_NONE;
    if (demoted_i) begin
      replay = RPL_DEMOTED;
    end else if ((!complete || bi_dirty) && (pass_i.cls != CLS_EVICT) && wbq_hit_i) begin
      replay = RPL_WBQ_HIT;
    end else if (sf_alloc_full && sf_vic_none_i) begin
      replay = RPL_WAYS_LOCKED;
    end else if ((sf_alloc_full && vcam_hit_i[1]) || (need_slc_victim && vcam_hit_i[0])
                 || (fill && slc_vic_shut_i)) begin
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
  assign excl_clear_o     = go && excl_clear;
  assign slc_discard_o    = go && discard;
  assign evict_o          = go && need_slc_victim;
  assign sf_alloc_o       = go && need_sf_alloc;

endmodule
