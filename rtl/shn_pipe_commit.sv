// P3 and P4 of the tag pipeline: decision, write-back, side requests and the result
//
// The lookup of P2 is registered into P3, where the decision is made and the tag row, the SF
// update and every side request are formed from it. The result and the events are registered
// once more (P4) before they fan out to the trackers and the counters.
module shn_pipe_commit
  import shn_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       dmt_en_i,
    input  logic                                       dct_en_i,
    input  logic                                       instr_alloc_en_i,
    input  logic                                       p2_valid_i,
    input  shn_pass_req_t                              p2_pass_i,
    input  logic           [          1:0]             p2_grp_i,
    input  shn_tag_row_t                               p2_row_i,
    input  logic           [ SLC_WAYS-1:0]             p2_slc_lock_i,
    input  shn_trk_lock_t                              p2_own_lock_i,
    input  logic                                       p2_hit_i,
    input  logic           [    WAY_W-1:0]             p2_hit_way_i,
    input  logic                                       p2_vic_found_i,
    input  logic           [    WAY_W-1:0]             p2_vic_way_i,
    input  logic           [   LINE_W-1:0]             p2_vic_line_i,
    input  logic           [ SLC_WAYS-1:0][       1:0] p2_aged_i,
    input  logic           [    WAY_W-1:0]             p2_clean_way_i,
    input  logic                                       p2_clean_any_i,
    input  logic                                       p2_dirty_any_i,
    input  logic                                       p2_flush_whole_i,
    input  logic                                       sf_lk_hit_i,
    input  logic           [    WAY_W-1:0]             sf_lk_way_i,
    input  shn_sf_entry_t                              sf_lk_entry_i,
    input  logic                                       sf_lk_all_used_i,
    input  logic                                       sf_vic_valid_i,
    input  logic                                       sf_vic_none_i,
    input  logic           [    WAY_W-1:0]             sf_vic_way_i,
    input  shn_sf_entry_t                              sf_vic_entry_i,
    input  logic           [   LINE_W-1:0]             sf_vic_line_i,
    input  logic                                       wbq_search_hit_i,
    input  logic           [N_CLUSTER-1:0]             excl_next_match_i,
    input  logic                                       p3_poc_i,
    input  logic                                       p3_flush_i,
    input  logic                                       p3_scrub_i,
    input  logic           [SLC_SET_W-1:0]             p3_slc_set_i,
    input  logic           [ SF_SET_W-1:0]             p3_sf_set_i,
    // Closed groups, a power-down request written in this cycle included
    input  logic           [ N_WAYGRP-1:0]             grp_closed_i,
    input  logic           [ N_WAYGRP-1:0]             grp_off_i,
    input  logic                                       set_stall_i,
    output logic           [          1:0]             vcam_valid_o,
    output logic           [          1:0][LINE_W-1:0] vcam_line_o,
    output logic                                       vcam_pass_o,
    input  logic           [          1:0]             vcam_hit_i,
    input  logic                                       pass_demoted_i,
    output logic                                       tag_wr_valid_o,
    output shn_tag_row_t                               tag_wr_row_o,
    output logic                                       res_valid_o,
    output shn_pass_res_t                              res_o,
    output logic                                       sf_upd_valid_o,
    output logic           [   LINE_W-1:0]             sf_upd_line_o,
    output logic           [    WAY_W-1:0]             sf_upd_way_o,
    output shn_sf_entry_t                              sf_upd_entry_o,
    output logic                                       part_inc_valid_o,
    output logic           [   PART_W-1:0]             part_inc_id_o,
    output logic                                       part_dec_valid_o,
    output logic           [   PART_W-1:0]             part_dec_id_o,
    output logic                                       wbq_alloc_valid_o,
    output shn_wbq_alloc_t                             wbq_alloc_o,
    output logic           [ N_WAYGRP-1:0]             wbq_alloc_grp_o,
    input  logic           [    WBQ_W-1:0]             wbq_alloc_idx_i,
    input  logic                                       wbq_full_i,
    input  logic                                       wbq_nearly_full_i,
    output logic                                       turn_wake_valid_o,
    output logic           [    TRK_W-1:0]             turn_wake_trk_o,
    output logic                                       bi_req_valid_o,
    output shn_trk_alloc_t                             bi_req_o,
    input  logic                                       bi_avail_i,
    output logic                                       excl_valid_o,
    output shn_excl_op_e                               excl_op_o,
    output logic           [     CL_W-1:0]             excl_cluster_o,
    output logic           [   LINE_W-1:0]             excl_line_o,
    output logic                                       flush_done_valid_o,
    output logic                                       flush_done_whole_o,
    output logic                                       scrub_res_valid_o,
    output logic           [ SLC_WAYS-1:0]             scrub_res_ways_o,
    output logic                                       evt_hit_o,
    output logic                                       evt_miss_o,
    output logic                                       evt_read_hit_o,
    output logic                                       evt_read_miss_o,
    output logic                                       evt_fill_o,
    output logic                                       evt_evict_o,
    output logic                                       evt_sf_alloc_o,
    output logic                                       evt_sf_bi_o,
    output logic                                       evt_pass_o,
    output logic                                       evt_replay_o,
    output logic                                       evt_complete_o,
    output logic                                       evt_set_stall_o,
    output logic                                       busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned GRP_W = $clog2(N_WAYGRP);

  typedef struct packed {
    shn_pass_req_t            pass;
    logic [1:0]               grp;
    shn_tag_row_t             row;
    logic [SLC_WAYS-1:0]      slc_lock;
    shn_trk_lock_t            own_lock;
    logic                     hit;
    logic [WAY_W-1:0]         hit_way;
    logic                     vic_found;
    logic [WAY_W-1:0]         vic_way;
    logic [LINE_W-1:0]        vic_line;
    logic [SLC_WAYS-1:0][1:0] aged;
    logic                     sf_hit;
    logic [WAY_W-1:0]         sf_way;
    shn_sf_entry_t            sf_entry;
    logic                     sf_all_used;
    logic                     sf_vic_valid;
    logic                     sf_vic_none;
    logic [WAY_W-1:0]         sf_vic_way;
    shn_sf_entry_t            sf_vic_entry;
    logic [LINE_W-1:0]        sf_vic_line;
    logic                     wbq_hit;
    logic [WAY_W-1:0]         clean_way;
    logic                     clean_any;
    logic                     dirty_any;
    logic                     flush_whole;
    logic                     excl_pass;
  } p3_t;

  p3_t             p3_q;

  // Exclusive monitor check. The monitor unit registers the match of the pass in P1 with that
  // cycle's update, and the update made by the pass now in P3 is applied here, as the monitor unit
  // applies it. The result is the one the monitors give after this cycle.
  logic [CL_W-1:0] p2_cluster;
  logic            excl_same_line;
  logic            excl_writes_own;
  logic            excl_spares_own;
  logic            excl_clears_own;
  logic            p2_excl_pass;

  assign p2_cluster = p2_pass_i.src_id[CL_W-1:0];
  assign excl_same_line = (p3_q.pass.line == p2_pass_i.line);
  assign excl_writes_own = excl_valid_o && (excl_op_o inside {EXCL_SET, EXCL_SET_UNIQUE})
                         && (excl_cluster_o == p2_cluster);
  assign excl_spares_own = (excl_op_o inside {EXCL_CLEAR_OTHERS, EXCL_SET_UNIQUE})
                         && (excl_cluster_o == p2_cluster);
  assign excl_clears_own = excl_valid_o && excl_same_line && !excl_spares_own
                         && (excl_op_o inside {EXCL_CLEAR, EXCL_CLEAR_OTHERS, EXCL_SET_UNIQUE});
  assign p2_excl_pass = excl_writes_own ? excl_same_line
                                        : (excl_next_match_i[p2_cluster] && !excl_clears_own);

  always_ff @(posedge clk_i) begin
    if (p2_valid_i) begin
      p3_q.pass         <= p2_pass_i;
      p3_q.grp          <= p2_grp_i;
      p3_q.row          <= p2_row_i;
      p3_q.slc_lock     <= p2_slc_lock_i;
      p3_q.own_lock     <= p2_own_lock_i;
      p3_q.hit          <= p2_hit_i;
      p3_q.hit_way      <= p2_hit_way_i;
      p3_q.vic_found    <= p2_vic_found_i;
      p3_q.vic_way      <= p2_vic_way_i;
      p3_q.vic_line     <= p2_vic_line_i;
      p3_q.aged         <= p2_aged_i;
      p3_q.sf_hit       <= sf_lk_hit_i;
      p3_q.sf_way       <= sf_lk_way_i;
      p3_q.sf_entry     <= sf_lk_entry_i;
      p3_q.sf_all_used  <= sf_lk_all_used_i;
      p3_q.sf_vic_valid <= sf_vic_valid_i;
      p3_q.sf_vic_none  <= sf_vic_none_i;
      p3_q.sf_vic_way   <= sf_vic_way_i;
      p3_q.sf_vic_entry <= sf_vic_entry_i;
      p3_q.sf_vic_line  <= sf_vic_line_i;
      p3_q.wbq_hit      <= wbq_search_hit_i;
      p3_q.clean_way    <= p2_clean_way_i;
      p3_q.clean_any    <= p2_clean_any_i;
      p3_q.dirty_any    <= p2_dirty_any_i;
      p3_q.flush_whole  <= p2_flush_whole_i;
      p3_q.excl_pass    <= p2_excl_pass;
    end
  end

  logic           p3_poc;
  logic           p3_flush;
  shn_tag_entry_t p3_vic_entry;
  shn_tag_entry_t p3_hit_entry;

  assign p3_poc = p3_poc_i;
  assign p3_flush = p3_flush_i;
  assign p3_vic_entry = p3_q.row[p3_q.vic_way];
  assign p3_hit_entry = p3_q.row[p3_q.hit_way];

  // A group can close between the victim choice in P2 and the decision, and a fill must then
  // replay rather than land in it
  logic p3_vic_shut;

  assign p3_vic_shut = grp_closed_i[p3_q.vic_way[WAY_W-1-:GRP_W]]
                     || grp_off_i[p3_q.vic_way[WAY_W-1-:GRP_W]];

  // Victim search in the hazard CAM
  assign vcam_valid_o[0] = (p3_poc && !p3_q.hit && p3_q.vic_found && p3_vic_entry.valid)
                         || (p3_flush && p3_q.dirty_any);
  assign vcam_line_o[0] = p3_q.vic_line;
  assign vcam_valid_o[1] = p3_poc && !p3_q.sf_hit && p3_q.sf_vic_valid && !p3_q.sf_vic_none;
  assign vcam_line_o[1] = p3_q.sf_vic_line;
  assign vcam_pass_o = p3_poc;

  shn_pass_res_t             dec_res;
  logic                      dec_touch;
  logic                      dec_fill;
  logic                      dec_fill_dirty;
  logic                      dec_mark_dirty;
  logic                      dec_sf_upd;
  logic          [WAY_W-1:0] dec_sf_way;
  shn_sf_entry_t             dec_sf_entry;
  logic                      dec_bi;
  logic                      dec_wbq;
  logic                      dec_wbq_victim;
  logic                      dec_part_inc;
  logic                      dec_part_dec;
  logic                      dec_excl_set;
  logic                      dec_excl_clear;
  logic                      dec_discard;
  logic                      dec_evict;
  logic                      dec_sf_alloc;

  // Turns of the back-invalidations for the kept write-back queue entry
  logic                      p3_bi;
  logic                      p3_wbq_full;
  logic                      bi_wait_any;
  logic                      turn_mine;
  logic                      turn_busy;

  assign p3_bi = p3_q.pass.cls == CLS_BACK_INV;

  shn_bi_turn u_bi_turn (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pass_valid_i     (p3_poc),
      .bi_i             (p3_bi),
      .trk_i            (p3_q.pass.trk),
      .wbq_full_i       (wbq_full_i),
      .wbq_nearly_full_i(wbq_nearly_full_i),
      .full_o           (p3_wbq_full),
      .replay_i         (dec_res.replay),
      .wait_any_o       (bi_wait_any),
      .turn_mine_o      (turn_mine),
      .wake_valid_o     (turn_wake_valid_o),
      .wake_trk_o       (turn_wake_trk_o),
      .busy_o           (turn_busy)
  );

  shn_pipe_decide u_decide (
      .dmt_en_i        (dmt_en_i),
      .dct_en_i        (dct_en_i),
      .instr_alloc_en_i(instr_alloc_en_i),
      .pass_i          (p3_q.pass),
      .own_lock_i      (p3_q.own_lock),
      .slc_set_i       (p3_slc_set_i),
      .sf_set_i        (p3_sf_set_i),
      .slc_hit_i       (p3_q.hit),
      .slc_hit_way_i   (p3_q.hit_way),
      .slc_hit_entry_i (p3_hit_entry),
      .slc_vic_found_i (p3_q.vic_found),
      .slc_vic_way_i   (p3_q.vic_way),
      .slc_vic_shut_i  (p3_vic_shut),
      .slc_vic_entry_i (p3_vic_entry),
      .sf_hit_i        (p3_q.sf_hit),
      .sf_way_i        (p3_q.sf_way),
      .sf_entry_i      (p3_q.sf_entry),
      .sf_all_used_i   (p3_q.sf_all_used),
      .sf_vic_valid_i  (p3_q.sf_vic_valid),
      .sf_vic_none_i   (p3_q.sf_vic_none),
      .sf_vic_way_i    (p3_q.sf_vic_way),
      .vcam_hit_i      (vcam_hit_i & vcam_valid_o),
      .demoted_i       (pass_demoted_i),
      .wbq_hit_i       (p3_q.wbq_hit),
      .wbq_full_i      (p3_wbq_full),
      .wbq_idx_i       (wbq_alloc_idx_i),
      .bi_avail_i      (bi_avail_i),
      .excl_pass_i     (p3_q.excl_pass),
      .res_o           (dec_res),
      .slc_touch_o     (dec_touch),
      .slc_fill_o      (dec_fill),
      .slc_fill_dirty_o(dec_fill_dirty),
      .slc_mark_dirty_o(dec_mark_dirty),
      .sf_upd_valid_o  (dec_sf_upd),
      .sf_upd_way_o    (dec_sf_way),
      .sf_upd_entry_o  (dec_sf_entry),
      .bi_valid_o      (dec_bi),
      .wbq_valid_o     (dec_wbq),
      .wbq_victim_o    (dec_wbq_victim),
      .part_inc_o      (dec_part_inc),
      .part_dec_o      (dec_part_dec),
      .slc_discard_o   (dec_discard),
      .excl_set_o      (dec_excl_set),
      .excl_clear_o    (dec_excl_clear),
      .evict_o         (dec_evict),
      .sf_alloc_o      (dec_sf_alloc)
  );

  // Flush: one clean way is invalidated in place, and one dirty way goes to a flush tracker that
  // writes it back. The dirty line is searched in the hazard CAM first, because a tracker that
  // already works on it (an earlier flush tracker among them) must finish before we ask again.
  logic flush_req;

  assign flush_req = p3_flush && p3_q.dirty_any && !vcam_hit_i[0] && bi_avail_i;

  assign flush_done_valid_o = p3_flush;
  assign flush_done_whole_o = p3_q.flush_whole;

  // Scrub: every valid, unlocked way of a powered group
  logic p3_scrub;

  assign p3_scrub          = p3_scrub_i;
  assign scrub_res_valid_o = p3_scrub;

  always_comb begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      scrub_res_ways_o[w] = p3_q.row[w].valid && !p3_q.slc_lock[w] && !grp_off_i[w/WAYS_PER_GRP];
    end
  end

  // A completing pass that restores or cleans a hit line's dirty bit
  logic dec_clean;

  assign dec_clean = p3_q.hit && dec_res.slc_clean;

  // Tag row write-back
  always_comb begin
    tag_wr_row_o = p3_q.row;
    if (dec_touch) begin
      tag_wr_row_o[p3_q.hit_way].rrip = 2'd0;
    end
    if (dec_mark_dirty) begin
      tag_wr_row_o[p3_q.hit_way].dirty = 1'b1;
    end
    if (dec_clean) begin
      tag_wr_row_o[p3_q.hit_way].dirty = 1'b0;
    end
    if (dec_fill) begin
      for (int unsigned w = 0; w < SLC_WAYS; w++) begin
        tag_wr_row_o[w].rrip = p3_q.aged[w];
      end
      tag_wr_row_o[p3_q.vic_way] = '{
          valid: 1'b1,
          dirty: dec_fill_dirty,
          tag: shn_slc_tag(p3_q.pass.line),
          part_id: p3_q.pass.part_id,
          rrip: 2'd2
      };
    end
    if (p3_flush && p3_q.clean_any) begin
      tag_wr_row_o[p3_q.clean_way].valid = 1'b0;
    end
    if (dec_discard) begin
      tag_wr_row_o[p3_q.hit_way].valid = 1'b0;
    end
  end

  assign tag_wr_valid_o = (p3_poc && (dec_touch || dec_mark_dirty || dec_clean || dec_fill
                       || dec_discard))
                      || (p3_flush && p3_q.clean_any);

  // P4: the result is registered once more before it fans out to every tracker, which keeps the
  // decision and the exclusive-monitor check out of the trackers' next state. The lock it records
  // still lands before a younger pass of the same set compares locks in P1.
  logic          res_valid_q;
  shn_pass_res_t res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= p3_poc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_poc) begin
      res_q <= dec_res;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;

  // Side requests

  assign sf_upd_valid_o = p3_poc && dec_sf_upd;
  assign sf_upd_line_o = p3_q.pass.line;
  assign sf_upd_way_o = dec_sf_way;
  assign sf_upd_entry_o = dec_sf_entry;

  // Back-invalidations come from tracker passes and flush requests from flush passes, and only one
  // pass is in P3, so the two never meet on the allocation port
  always_comb begin
    bi_req_o                  = '0;
    bi_req_o.req.qos          = '1;
    bi_req_o.req.exp_comp_ack = 1'b0;
    if (p3_flush) begin
      bi_req_o.kind     = TRK_FLUSH;
      bi_req_o.cls      = CLS_FLUSH;
      bi_req_o.req.addr = {p3_q.vic_line, LINE_OFS_W'(0)};
    end else begin
      bi_req_o.kind        = TRK_BACK_INV;
      bi_req_o.cls         = CLS_BACK_INV;
      bi_req_o.req.addr    = {p3_q.sf_vic_line, LINE_OFS_W'(0)};
      bi_req_o.bi_presence = p3_q.sf_vic_entry.presence;
      bi_req_o.bi_unique   = p3_q.sf_vic_entry.unique_flag;
    end
  end

  assign bi_req_valid_o    = (p3_poc && dec_bi) || flush_req;

  assign wbq_alloc_valid_o = p3_poc && dec_wbq;
  assign wbq_alloc_o.line  = dec_wbq_victim ? p3_q.vic_line : p3_q.pass.line;
  assign wbq_alloc_o.lb    = p3_q.pass.lb;
  // A victim or a dropped SLC line is accounted to its own partition
  always_comb begin
    wbq_alloc_o.part_id = p3_q.pass.part_id;
    if (dec_wbq_victim) begin
      wbq_alloc_o.part_id = p3_vic_entry.part_id;
    end else if (p3_q.hit) begin
      wbq_alloc_o.part_id = p3_hit_entry.part_id;
    end
  end

  // Way group that still holds the entry's data: a dirty victim, or a line dropped on a hit
  always_comb begin
    wbq_alloc_grp_o = '0;
    if (dec_wbq_victim) begin
      wbq_alloc_grp_o[p3_q.vic_way[WAY_W-1-:GRP_W]] = 1'b1;
    end else if (p3_q.hit) begin
      wbq_alloc_grp_o[p3_q.hit_way[WAY_W-1-:GRP_W]] = 1'b1;
    end
  end

  assign part_inc_valid_o = p3_poc && dec_part_inc;
  assign part_inc_id_o    = p3_q.pass.part_id;
  // A pass evicts a victim or discards its own line, never both
  always_comb begin
    part_dec_valid_o = (p3_poc && (dec_part_dec || dec_discard)) || (p3_flush && p3_q.clean_any);
    part_dec_id_o    = p3_vic_entry.part_id;
    if (p3_flush) begin
      part_dec_id_o = p3_q.row[p3_q.clean_way].part_id;
    end else if (dec_discard) begin
      part_dec_id_o = p3_hit_entry.part_id;
    end
  end

  assign excl_valid_o = p3_poc && (dec_excl_set || dec_excl_clear);
  // Every request but CleanUnique spares a cluster requester's own monitor when it clears the
  // others, and an exclusive read granted UC sets its own while clearing the others
  logic excl_spare;

  assign excl_spare = (p3_q.pass.src_id < NID_W'(N_CLUSTER))
                    && (p3_q.pass.opcode != REQ_CLEAN_UNIQUE);

  always_comb begin
    if (dec_excl_set && dec_excl_clear) begin
      excl_op_o = EXCL_SET_UNIQUE;
    end else if (dec_excl_clear) begin
      excl_op_o = excl_spare ? EXCL_CLEAR_OTHERS : EXCL_CLEAR;
    end else begin
      excl_op_o = EXCL_SET;
    end
  end
  assign excl_cluster_o = p3_q.pass.src_id[CL_W-1:0];
  assign excl_line_o    = p3_q.pass.line;

  // Events, registered so that the decision does not reach the counters and their clock gate in
  // the same cycle
  typedef struct packed {
    logic hit;
    logic miss;
    logic read_hit;
    logic read_miss;
    logic fill;
    logic evict;
    logic sf_alloc;
    logic sf_bi;
    logic pass;
    logic replay;
    logic complete;
    logic set_stall;
  } evt_t;

  evt_t evt_d;
  evt_t evt_q;
  logic p3_lookup;
  logic p3_read;

  assign p3_read = p3_q.pass.cls inside {CLS_READ, CLS_READ_ONCE, CLS_READ_NOSNP, CLS_READ_UNIQUE};
  // Flush and back-invalidation trackers are decided from allocation, so only requests count
  assign p3_lookup = p3_poc && (dec_res.replay == RPL_NONE) && (p3_q.pass.kind != PASS_COMPLETE)
                   && !(p3_q.pass.cls inside {CLS_FLUSH, CLS_BACK_INV});

  always_comb begin
    evt_d.hit       = p3_lookup && p3_q.hit;
    evt_d.miss      = p3_lookup && !p3_q.hit;
    evt_d.read_hit  = p3_lookup && p3_q.hit && p3_read;
    evt_d.read_miss = p3_lookup && !p3_q.hit && p3_read;
    evt_d.fill      = p3_poc && dec_fill;
    evt_d.evict     = p3_poc && dec_evict;
    evt_d.sf_alloc  = p3_poc && dec_sf_alloc;
    evt_d.sf_bi     = p3_poc && dec_bi;
    evt_d.pass      = p3_poc;
    evt_d.replay    = p3_poc && (dec_res.replay != RPL_NONE);
    evt_d.complete  = p3_poc && (dec_res.replay == RPL_NONE) && (p3_q.pass.kind == PASS_COMPLETE);
    evt_d.set_stall = set_stall_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_hit_o = evt_q.hit;
  assign evt_miss_o = evt_q.miss;
  assign evt_read_hit_o = evt_q.read_hit;
  assign evt_read_miss_o = evt_q.read_miss;
  assign evt_fill_o = evt_q.fill;
  assign evt_evict_o = evt_q.evict;
  assign evt_sf_alloc_o = evt_q.sf_alloc;
  assign evt_sf_bi_o = evt_q.sf_bi;
  assign evt_pass_o = evt_q.pass;
  assign evt_replay_o = evt_q.replay;
  assign evt_complete_o = evt_q.complete;
  assign evt_set_stall_o = evt_q.set_stall;

  assign busy_o = res_valid_q || (evt_q != '0) || turn_busy;

  // Assertions

  `SHN_ASSERT(a_bi_avail, bi_req_valid_o |-> bi_avail_i, clk_i, rst_ni)
  `SHN_ASSERT(a_one_dec, !(dec_discard && dec_part_dec), clk_i, rst_ni)
  `SHN_ASSERT(
      a_flush_req_dirty,
      flush_req |-> p3_vic_entry.valid && p3_vic_entry.dirty && !p3_q.slc_lock[p3_q.vic_way] && (p3_q.vic_way[WAY_W-1-:2] == p3_q.grp),
      clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_room, wbq_alloc_valid_o |-> !wbq_full_i, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_last_kept,
              wbq_alloc_valid_o && (p3_q.pass.cls != CLS_BACK_INV) |-> !wbq_nearly_full_i, clk_i,
              rst_ni)
  `SHN_ASSERT(a_wbq_turn_kept,
              wbq_alloc_valid_o && p3_bi && wbq_nearly_full_i && bi_wait_any |-> turn_mine, clk_i,
              rst_ni)
  // A later pass finds a dirty victim in the queue from the cycle its tag is written
  `SHN_ASSERT(
      a_wbq_victim_with_tag,
      p3_poc && dec_res.evict_dirty |-> wbq_alloc_valid_o && dec_wbq_victim && tag_wr_valid_o,
      clk_i, rst_ni)
  `SHN_ASSERT(a_victim_unlocked, p3_poc && dec_fill |-> !p3_q.slc_lock[p3_q.vic_way] && p3_q.vic_found,
              clk_i, rst_ni)
  `SHN_ASSERT(a_sf_alloc_unlocked, sf_upd_valid_o && !p3_q.sf_hit |-> !p3_q.sf_vic_none, clk_i,
              rst_ni)
  `SHN_ASSERT(
      a_replay_quiet,
      p3_poc && (dec_res.replay != RPL_NONE) |-> !sf_upd_valid_o && !bi_req_valid_o && !wbq_alloc_valid_o && !tag_wr_valid_o && !part_inc_valid_o,
      clk_i, rst_ni)

endmodule
