// Tracker state and the steps passed between the tracker's stages
package shn_trk_pkg;

  import shn_pkg::*;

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
    // A deciding pass replayed: its line buffers go back before the tracker asks again
    logic                 rpl_return;
    // Pending commands
    logic                 snp_pend;
    logic                 mem_pend;
    shn_mem_kind_e        mem_kind;
    logic                 mem_drop;
    logic                 da_pend;
    shn_da_op_e           da_op;
    // A DA_READ_LB whose line leaves the SLC, and one of a dirty victim rather than our own line
    logic                 da_leaves;
    logic                 da_victim;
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
    // Atomics: the operand's buffer beside the old line's, taken with it as a pair, the old line
    // and the operand each in, and the ALU
    logic                 alt_need;
    logic                 alt_valid;
    logic [LB_W-1:0]      alt;
    logic                 alt_free;
    logic                 alt_return;
    logic                 atom_line;
    logic                 atom_data;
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
    logic                 data_snooped;
    logic                 data_placed;
    logic                 fill_bad;
  } shn_trk_state_t;

  // Request kinds
  typedef struct packed {
    logic copy_back;
    logic write;
    logic cmo;
    logic flush;
    logic atomic;
    logic stash;
    logic atomic_store;
    logic partial;
    logic implied_dirty;
    logic full_copy_back;
    logic ack_expected;
    logic back_inv;
  } shn_trk_kind_t;

  // Steps that one stage asks of a later one
  typedef struct packed {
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
    logic          place_leaves;
    logic          place_victim;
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
  } shn_trk_step_t;

  localparam shn_trk_step_t TRK_STEP_NONE = '{
      dispatch_src: DSRC_NONE,
      place_kind: MEM_WRITE,
      atom_fetch_src: DSRC_NONE,
      default: '0
  };

endpackage
