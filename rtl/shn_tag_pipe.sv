// SLC tag pipeline: one lookup pass a cycle over the SLC tags and the snoop filter
//
// P0 picks a client (tracker pass, flush or scrub), holds it while an older pass in P1..P3 works on
// the same SLC or SF set, and reads the tag and SF sets. P1 takes the tag row and compares the sets
// against every tracker's locks. P2 compares tags, chooses the RRIP victim and gets the SF result.
// P3 decides and writes the tag and SF rows back, and P4 returns the result to the tracker.
module shn_tag_pipe
  import shn_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // The pipeline reads a few configuration fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_cfg_t                                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  shn_pwr_e                                   tag_pwr_i,
    output logic                                       init_done_o,
    input  logic                                       pass_valid_i,
    input  shn_pass_req_t                              pass_i,
    output logic                                       pass_ready_o,
    output logic                                       res_valid_o,
    output shn_pass_res_t                              res_o,
    input  shn_trk_lock_t  [    N_TRK-1:0]             trk_lock_i,
    output logic           [          1:0]             vcam_valid_o,
    output logic           [          1:0][LINE_W-1:0] vcam_line_o,
    output logic                                       vcam_pass_o,
    output logic           [    TRK_W-1:0]             vcam_next_trk_o,
    input  logic           [          1:0]             vcam_hit_i,
    input  logic                                       pass_demoted_i,
    output logic                                       sf_lk_valid_o,
    input  logic                                       sf_lk_ready_i,
    output logic           [  SF_WAYS-1:0]             sf_lock_mask_o,
    input  logic                                       sf_lk_hit_i,
    input  logic           [    WAY_W-1:0]             sf_lk_way_i,
    input  shn_sf_entry_t                              sf_lk_entry_i,
    input  logic                                       sf_lk_all_used_i,
    input  logic                                       sf_vic_valid_i,
    input  logic                                       sf_vic_none_i,
    input  logic           [    WAY_W-1:0]             sf_vic_way_i,
    input  shn_sf_entry_t                              sf_vic_entry_i,
    input  logic           [   LINE_W-1:0]             sf_vic_line_i,
    output logic                                       sf_upd_valid_o,
    output logic           [   LINE_W-1:0]             sf_upd_line_o,
    output logic           [    WAY_W-1:0]             sf_upd_way_o,
    output shn_sf_entry_t                              sf_upd_entry_o,
    input  logic                                       sf_init_done_i,
    output logic           [   PART_W-1:0]             part_lk_id_o,
    input  shn_part_info_t                             part_lk_info_i,
    output logic                                       part_inc_valid_o,
    output logic           [   PART_W-1:0]             part_inc_id_o,
    output logic                                       part_dec_valid_o,
    output logic           [   PART_W-1:0]             part_dec_id_o,
    output logic           [   LINE_W-1:0]             wbq_search_line_o,
    input  logic                                       wbq_search_hit_i,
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
    output logic           [   LINE_W-1:0]             excl_next_line_o,
    input  logic           [N_CLUSTER-1:0]             excl_next_match_i,
    input  logic           [ N_WAYGRP-1:0]             grp_closed_i,
    input  logic           [ N_WAYGRP-1:0]             grp_off_i,
    input  logic                                       flush_valid_i,
    input  logic           [SLC_SET_W-1:0]             flush_set_i,
    input  logic           [          1:0]             flush_grp_i,
    output logic                                       flush_ready_o,
    output logic                                       flush_done_valid_o,
    output logic                                       flush_done_whole_o,
    input  logic                                       scrub_valid_i,
    input  logic           [SLC_SET_W-1:0]             scrub_set_i,
    output logic                                       scrub_ready_o,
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
    output logic                                       side_wake_o,
    output logic                                       busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned TAG_ROW_W = $bits(shn_tag_row_t);
  localparam int unsigned N_STAGE = 3;
  localparam int unsigned GRP_W = $clog2(N_WAYGRP);

  typedef enum logic [1:0] {
    CLIENT_POC   = 2'd0,
    CLIENT_FLUSH = 2'd1,
    CLIENT_SCRUB = 2'd2
  } client_e;

  // Stage state, index 0..2 for P1..P3
  typedef struct packed {
    logic                 valid;
    client_e              client;
    logic [SLC_SET_W-1:0] slc_set;
    logic [SF_SET_W-1:0]  sf_set;
  } stage_t;

  stage_t  [N_STAGE-1:0] stage_q;

  // P0: arbitration and interlock

  // Flush and scrub go after tracker passes, but take the slot once they waited flush_min_rate cycles
  logic    [        7:0] maint_wait_q;
  logic                  maint_valid;
  logic                  maint_first;
  client_e               p0_client;
  logic                  p0_valid;

  assign maint_valid = flush_valid_i || scrub_valid_i;
  assign maint_first = (cfg_i.flush_min_rate != '0) && (maint_wait_q >= cfg_i.flush_min_rate);

  always_comb begin
    p0_client = CLIENT_POC;
    if (pass_valid_i && !(maint_first && maint_valid)) begin
      p0_client = CLIENT_POC;
    end else if (flush_valid_i) begin
      p0_client = CLIENT_FLUSH;
    end else if (scrub_valid_i) begin
      p0_client = CLIENT_SCRUB;
    end
  end

  assign p0_valid = pass_valid_i || maint_valid;

  logic [SLC_SET_W-1:0] p0_slc_set;
  logic [ SF_SET_W-1:0] p0_sf_set;
  logic                 p0_interlock;
  logic                 tag_rd_ready;
  logic                 p0_go;

  always_comb begin
    unique case (p0_client)
      CLIENT_FLUSH: p0_slc_set = flush_set_i;
      CLIENT_SCRUB: p0_slc_set = scrub_set_i;
      default:      p0_slc_set = shn_slc_set(pass_i.line);
    endcase
  end

  assign p0_sf_set = shn_sf_set(pass_i.line);

  always_comb begin
    p0_interlock = 1'b0;
    for (int unsigned s = 0; s < N_STAGE; s++) begin
      if (stage_q[s].valid && ((stage_q[s].slc_set == p0_slc_set)
          || ((stage_q[s].client == CLIENT_POC) && (p0_client == CLIENT_POC)
          && (stage_q[s].sf_set == p0_sf_set)))) begin
        p0_interlock = 1'b1;
      end
    end
  end

  // The tag read and the SF lookup are accepted together. Were one array to take reads that the
  // other refused, their write-buffer reservations could alternate and no pass would ever go.
  logic tag_rd_valid;

  assign tag_rd_valid = p0_valid && !p0_interlock && ((p0_client != CLIENT_POC) || sf_lk_ready_i);
  assign sf_lk_valid_o = p0_valid && !p0_interlock && (p0_client == CLIENT_POC) && tag_rd_ready;
  assign p0_go = p0_valid && !p0_interlock && tag_rd_ready
               && ((p0_client != CLIENT_POC) || sf_lk_ready_i);

  // Both arrays' readies go in at the last gate, because they arrive late at this unit
  logic pass_clear;

  assign pass_clear = pass_valid_i && !(maint_first && maint_valid) && !p0_interlock;
  assign pass_ready_o = pass_clear && tag_rd_ready && sf_lk_ready_i;
  assign flush_ready_o = p0_go && (p0_client == CLIENT_FLUSH);
  assign scrub_ready_o = p0_go && (p0_client == CLIENT_SCRUB);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_wait_q <= '0;
    end else if (!maint_valid || flush_ready_o || scrub_ready_o) begin
      maint_wait_q <= '0;
    end else if (maint_wait_q != '1) begin
      maint_wait_q <= maint_wait_q + 1'b1;
    end
  end

  // Tag array
  logic         [TAG_ROW_W-1:0] tag_rd_row;
  logic                         tag_wr_valid;
  shn_tag_row_t                 tag_wr_row;
  logic                         tag_init_done;
  logic                         tag_busy;

  shn_set_array #(
      .ROW_W (TAG_ROW_W),
      .SETS  (SLC_SETS),
      .BANKS (SLC_BANKS),
      .WR_LAT(N_STAGE)
  ) u_tag_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pwr_i      (tag_pwr_i),
      .rd_valid_i (tag_rd_valid),
      .rd_ready_o (tag_rd_ready),
      .rd_set_i   (p0_slc_set),
      .rd_row_o   (tag_rd_row),
      .wr_valid_i (tag_wr_valid),
      .wr_set_i   (stage_q[2].slc_set),
      .wr_row_i   (tag_wr_row),
      .init_done_o(tag_init_done),
      .busy_o     (tag_busy)
  );

  assign init_done_o = tag_init_done && sf_init_done_i;

  // Stage advance: the pipeline never stalls after P0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0].valid <= p0_go;
      stage_q[0].client <= p0_client;
      stage_q[0].slc_set <= p0_slc_set;
      stage_q[0].sf_set <= p0_sf_set;
      stage_q[N_STAGE-1:1] <= stage_q[N_STAGE-2:0];
    end
  end

  // P1: tag row, lock masks, partition lookup

  shn_pass_req_t p1_pass_q;
  logic [1:0]    p1_grp_q;

  always_ff @(posedge clk_i) begin
    if (p0_go) begin
      p1_pass_q <= pass_i;
      p1_grp_q  <= flush_grp_i;
      if (p0_client != CLIENT_POC) begin
        p1_pass_q.cls <= CLS_ILLEGAL;
      end
    end
  end

  logic [SLC_WAYS-1:0] p1_slc_lock;
  logic [ SF_WAYS-1:0] p1_sf_lock;
  logic                p1_own_poc;

  assign p1_own_poc = (stage_q[0].client == CLIENT_POC);

  // A tracker's own locks never block its pass
  always_comb begin
    p1_slc_lock = '0;
    p1_sf_lock  = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (!(p1_own_poc && (p1_pass_q.trk == TRK_W'(t)))) begin
        if (trk_lock_i[t].slc_valid && (trk_lock_i[t].slc_set == stage_q[0].slc_set)) begin
          p1_slc_lock[trk_lock_i[t].slc_way] = 1'b1;
        end
        if (trk_lock_i[t].sf_valid && (trk_lock_i[t].sf_set == stage_q[0].sf_set)) begin
          p1_sf_lock[trk_lock_i[t].sf_way] = 1'b1;
        end
      end
    end
  end

  assign part_lk_id_o = p1_pass_q.part_id;

  // P2: tag compare, victim choice, SF result

  // A power-down request closes its group in the cycle it is written
  logic [N_WAYGRP-1:0] grp_closed;

  assign grp_closed = grp_closed_i | cfg_i.waygrp_off_req;

  shn_pass_req_t                 p2_pass_q;
  logic           [         1:0] p2_grp_q;
  shn_tag_row_t                  p2_row_q;
  logic           [SLC_WAYS-1:0] p2_slc_lock_q;
  logic           [ SF_WAYS-1:0] p2_sf_lock_q;
  shn_trk_lock_t                 p2_own_lock_q;
  shn_part_info_t                p2_part_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0].valid) begin
      p2_pass_q     <= p1_pass_q;
      p2_grp_q      <= p1_grp_q;
      p2_row_q      <= shn_tag_row_t'(tag_rd_row);
      p2_slc_lock_q <= p1_slc_lock;
      p2_sf_lock_q  <= p1_sf_lock;
      p2_own_lock_q <= trk_lock_i[p1_pass_q.trk];
      p2_part_q     <= part_lk_info_i;
    end
  end

  assign sf_lock_mask_o    = p2_sf_lock_q;
  assign wbq_search_line_o = p2_pass_q.line;

  logic [ SLC_WAYS-1:0] p2_hit_vec;
  logic [    WAY_W-1:0] p2_hit_way;
  logic [ SLC_WAYS-1:0] p2_grp_shut;
  logic [ SLC_WAYS-1:0] p2_own_part;
  logic [ SLC_WAYS-1:0] p2_cand;
  logic [SLC_TAG_W-1:0] p2_tag;

  assign p2_tag = shn_slc_tag(p2_pass_q.line);

  always_comb begin
    p2_hit_way = '0;
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      p2_hit_vec[w]  = p2_row_q[w].valid && (p2_row_q[w].tag == p2_tag);
      p2_grp_shut[w] = grp_closed[w/WAYS_PER_GRP] || grp_off_i[w/WAYS_PER_GRP];
      p2_own_part[w] = p2_row_q[w].valid && (p2_row_q[w].part_id == p2_pass_q.part_id);
      if (p2_hit_vec[w]) begin
        p2_hit_way = WAY_W'(w);
      end
    end
  end

  // Candidates: partition mask, open groups, unlocked, own lines once at the capacity limit
  assign p2_cand = p2_part_q.way_mask & ~p2_grp_shut & ~p2_slc_lock_q
                 & (p2_part_q.at_limit ? p2_own_part : '1);

  logic                     p2_vic_found;
  logic [   WAY_W-1:0]      p2_vic_way;
  logic [SLC_WAYS-1:0][1:0] p2_aged;

  shn_rrip_victim u_victim (
      .row_i  (p2_row_q),
      .cand_i (p2_cand),
      .found_o(p2_vic_found),
      .way_o  (p2_vic_way),
      .rrip_o (p2_aged)
  );

  // Flush choice: one clean way to invalidate and the lowest dirty way to hand to a flush tracker.
  // A locked way of the group, or any way left valid, makes the pass report the set not whole.
  logic [SLC_WAYS-1:0] p2_flush_ways;
  logic [SLC_WAYS-1:0] p2_flush_clean;
  logic [SLC_WAYS-1:0] p2_flush_dirty;
  logic [SLC_WAYS-1:0] p2_flush_left;
  logic [   WAY_W-1:0] p2_clean_way;
  logic [   WAY_W-1:0] p2_dirty_way;
  logic                p2_clean_any;
  logic                p2_dirty_any;
  logic                p2_flush;
  logic [   WAY_W-1:0] p2_line_way;

  always_comb begin
    p2_clean_way = '0;
    p2_dirty_way = '0;
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      p2_flush_ways[w] = (w / WAYS_PER_GRP) == int'(p2_grp_q);
      p2_flush_clean[w] = p2_flush_ways[w] && p2_row_q[w].valid && !p2_row_q[w].dirty
                        && !p2_slc_lock_q[w];
      p2_flush_dirty[w] = p2_flush_ways[w] && p2_row_q[w].valid && p2_row_q[w].dirty
                        && !p2_slc_lock_q[w];
    end
    for (int w = SLC_WAYS - 1; w >= 0; w--) begin
      if (p2_flush_clean[w]) begin
        p2_clean_way = WAY_W'(w);
      end
      if (p2_flush_dirty[w]) begin
        p2_dirty_way = WAY_W'(w);
      end
    end
    p2_clean_any = (p2_flush_clean != '0);
    p2_dirty_any = (p2_flush_dirty != '0);
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      p2_flush_left[w] = p2_flush_ways[w] && (p2_row_q[w].valid || p2_slc_lock_q[w])
                       && !(p2_clean_any && (WAY_W'(w) == p2_clean_way));
    end
  end

  // A flush pass carries its dirty way where a tracker pass carries its victim
  assign p2_flush    = (stage_q[1].client == CLIENT_FLUSH);
  assign p2_line_way = p2_flush ? p2_dirty_way : p2_vic_way;

  // P3: decision and write-back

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

  p3_t p3_q;

  // Exclusive monitor check. The monitor unit registers the match of the pass in P1 with that
  // cycle's update, and the update made by the pass now in P3 is applied here, as the monitor unit
  // applies it. The result is the one the monitors give after this cycle.
  logic [CL_W-1:0] p2_cluster;
  logic            excl_same_line;
  logic            excl_writes_own;
  logic            excl_spares_own;
  logic            excl_clears_own;
  logic            p2_excl_pass;

  assign p2_cluster = p2_pass_q.src_id[CL_W-1:0];
  assign excl_same_line = (p3_q.pass.line == p2_pass_q.line);
  assign excl_writes_own = excl_valid_o && (excl_op_o inside {EXCL_SET, EXCL_SET_UNIQUE})
                         && (excl_cluster_o == p2_cluster);
  assign excl_spares_own = (excl_op_o inside {EXCL_CLEAR_OTHERS, EXCL_SET_UNIQUE})
                         && (excl_cluster_o == p2_cluster);
  assign excl_clears_own = excl_valid_o && excl_same_line && !excl_spares_own
                         && (excl_op_o inside {EXCL_CLEAR, EXCL_CLEAR_OTHERS, EXCL_SET_UNIQUE});
  assign p2_excl_pass = excl_writes_own ? excl_same_line
                                        : (excl_next_match_i[p2_cluster] && !excl_clears_own);

  always_ff @(posedge clk_i) begin
    if (stage_q[1].valid) begin
      p3_q.pass         <= p2_pass_q;
      p3_q.grp          <= p2_grp_q;
      p3_q.row          <= p2_row_q;
      p3_q.slc_lock     <= p2_slc_lock_q;
      p3_q.own_lock     <= p2_own_lock_q;
      p3_q.hit          <= (p2_hit_vec != '0);
      p3_q.hit_way      <= p2_hit_way;
      p3_q.vic_found    <= p2_vic_found;
      p3_q.vic_way      <= p2_line_way;
      p3_q.vic_line     <= shn_slc_line(stage_q[1].slc_set, p2_row_q[p2_line_way].tag);
      p3_q.aged         <= p2_aged;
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
      p3_q.clean_way    <= p2_clean_way;
      p3_q.clean_any    <= p2_clean_any && p2_flush;
      p3_q.dirty_any    <= p2_dirty_any && p2_flush;
      p3_q.flush_whole  <= (p2_flush_left == '0);
      p3_q.excl_pass    <= p2_excl_pass;
    end
  end

  logic           p3_poc;
  logic           p3_flush;
  shn_tag_entry_t p3_vic_entry;
  shn_tag_entry_t p3_hit_entry;

  assign p3_poc = stage_q[2].valid && (stage_q[2].client == CLIENT_POC);
  assign p3_flush = stage_q[2].valid && (stage_q[2].client == CLIENT_FLUSH);
  assign p3_vic_entry = p3_q.row[p3_q.vic_way];
  assign p3_hit_entry = p3_q.row[p3_q.hit_way];

  // A group can close between the victim choice in P2 and the decision, and a fill must then
  // replay rather than land in it
  logic p3_vic_shut;

  assign p3_vic_shut = grp_closed[p3_q.vic_way[WAY_W-1-:GRP_W]]
                     || grp_off_i[p3_q.vic_way[WAY_W-1-:GRP_W]];

  // Victim search in the hazard CAM
  assign vcam_valid_o[0] = (p3_poc && !p3_q.hit && p3_q.vic_found && p3_vic_entry.valid)
                         || (p3_flush && p3_q.dirty_any);
  assign vcam_line_o[0] = p3_q.vic_line;
  assign vcam_valid_o[1] = p3_poc && !p3_q.sf_hit && p3_q.sf_vic_valid && !p3_q.sf_vic_none;
  assign vcam_line_o[1] = p3_q.sf_vic_line;
  assign vcam_pass_o = p3_poc;
  assign vcam_next_trk_o = p2_pass_q.trk;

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

  // The last free write-back queue entry is kept for a back-invalidation's completing pass. Once
  // its line's older write has retired, it would otherwise lose every freed entry to passes that
  // are already in the pipeline, and its wait would have no bound.
  //
  // Back-invalidations that found no entry take the kept entry in turn, by tracker number after
  // the one served last. Without turns a younger back-invalidation that happens to be in P3 first
  // takes it, and a stream of them can hold one off for ever.
  logic                 p3_bi;
  logic                 p3_wbq_full;
  logic [    N_TRK-1:0] bi_wait_q;
  logic                 bi_wait_any;
  logic                 bi_served;
  logic                 turn_valid_q;
  logic [    TRK_W-1:0] turn_q;
  logic                 turn_held;
  logic                 turn_mine;
  logic                 turn_load;
  logic                 turn_pool_any;
  logic [    TRK_W-1:0] turn_next_idx;

  assign p3_bi = p3_q.pass.cls == CLS_BACK_INV;
  assign bi_wait_any = (bi_wait_q != '0);
  assign turn_held = turn_valid_q && bi_wait_q[turn_q];
  assign turn_mine = turn_held && (turn_q == p3_q.pass.trk);

  // In the cycle after its holder is served the turn still names it. Every waiter treats the
  // turn as held by another then, the old holder too.
  assign p3_wbq_full = !p3_bi ? wbq_nearly_full_i
                     : wbq_full_i || (wbq_nearly_full_i && bi_wait_any && !turn_mine);

  shn_pipe_decide u_decide (
      .dmt_en_i        (cfg_i.dmt_en),
      .dct_en_i        (cfg_i.dct_en),
      .instr_alloc_en_i(cfg_i.instr_alloc_en),
      .pass_i          (p3_q.pass),
      .own_lock_i      (p3_q.own_lock),
      .slc_set_i       (stage_q[2].slc_set),
      .sf_set_i        (stage_q[2].sf_set),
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

  // Waiting back-invalidations and the turn
  assign bi_served = p3_poc && p3_bi && (dec_res.replay == RPL_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_wait_q <= '0;
    end else if (p3_poc && p3_bi) begin
      if (dec_res.replay == RPL_WBQ_FULL) begin
        bi_wait_q[p3_q.pass.trk] <= 1'b1;
      end else if (bi_served) begin
        bi_wait_q[p3_q.pass.trk] <= 1'b0;
      end
    end
  end

  // A turn ends on the level of its holder's cleared bit, whatever cleared it, because a waiter
  // can take an entry out of turn while two are free. The search leaves out a waiter served in
  // this cycle, so a new holder still waits when its turn starts.
  //
  // The decision's replay comes late, so we search twice from registers, once with the P3
  // tracker's bit and once without it, and let bi_served pick one. Only the choice is behind the
  // decision, not the 64-bit search.
  logic [1:0][N_TRK-1:0] search_pool;
  logic [1:0]            search_any;
  logic [1:0][TRK_W-1:0] search_idx;

  always_comb begin
    search_pool[0] = bi_wait_q;
    search_pool[1] = bi_wait_q;
    search_pool[1][p3_q.pass.trk] = 1'b0;
  end

  for (genvar k = 0; k < 2; k++) begin : g_turn_search
    logic [N_TRK-1:0] after;
    logic [N_TRK-1:0] next;

    always_comb begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        after[t] = search_pool[k][t] && (TRK_W'(t) > turn_q);
      end
      next = (after != '0) ? after : search_pool[k];
      search_idx[k] = '0;
      for (int t = N_TRK - 1; t >= 0; t--) begin
        if (next[t]) begin
          search_idx[k] = TRK_W'(t);
        end
      end
    end

    assign search_any[k] = (search_pool[k] != '0);
  end

  assign turn_pool_any = bi_served ? search_any[1] : search_any[0];
  assign turn_next_idx = bi_served ? search_idx[1] : search_idx[0];

  assign turn_load = !turn_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= 1'b0;
      turn_q <= '0;
    end else if (turn_load) begin
      turn_valid_q <= turn_pool_any;
      if (turn_pool_any) begin
        turn_q <= turn_next_idx;
      end
    end
  end

  // The new holder may be asleep after a replay that found the turn held by another
  assign turn_wake_valid_o = turn_load && turn_pool_any;
  assign turn_wake_trk_o = turn_next_idx;

`ifndef SHN_NO_SVA
  // Turn advance as a circular distance from the old holder, for a_wbq_turn_advance
  logic                 turn_moved_q;
  logic [    TRK_W-1:0] turn_from_q;
  logic [    N_TRK-1:0] turn_pool_q;
  logic [      TRK_W:0] turn_distance;
  logic                 turn_skipped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_moved_q <= 1'b0;
      turn_from_q  <= '0;
      turn_pool_q  <= '0;
    end else begin
      turn_moved_q <= turn_wake_valid_o;
      turn_from_q  <= turn_q;
      turn_pool_q  <= bi_served ? search_pool[1] : search_pool[0];
    end
  end

  always_comb begin
    turn_distance = {1'b0, turn_q - turn_from_q};
    if (turn_distance == '0) begin
      turn_distance = (TRK_W + 1)'(N_TRK);
    end
    turn_skipped = 1'b0;
    for (int unsigned d = 1; d < N_TRK; d++) begin
      if (((TRK_W + 1)'(d) < turn_distance) && turn_pool_q[TRK_W'(turn_from_q + TRK_W'(d))]) begin
        turn_skipped = 1'b1;
      end
    end
  end
`endif

  // Flush: one clean way is invalidated in place, and one dirty way goes to a flush tracker that
  // writes it back. The dirty line is searched in the hazard CAM first, because a tracker that
  // already works on it (an earlier flush tracker among them) must finish before we ask again.
  logic flush_req;

  assign flush_req = p3_flush && p3_q.dirty_any && !vcam_hit_i[0] && bi_avail_i;

  assign flush_done_valid_o = p3_flush;
  assign flush_done_whole_o = p3_q.flush_whole;

  // Scrub: every valid, unlocked way of a powered group
  logic p3_scrub;

  assign p3_scrub          = stage_q[2].valid && (stage_q[2].client == CLIENT_SCRUB);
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
    tag_wr_row = p3_q.row;
    if (dec_touch) begin
      tag_wr_row[p3_q.hit_way].rrip = 2'd0;
    end
    if (dec_mark_dirty) begin
      tag_wr_row[p3_q.hit_way].dirty = 1'b1;
    end
    if (dec_clean) begin
      tag_wr_row[p3_q.hit_way].dirty = 1'b0;
    end
    if (dec_fill) begin
      for (int unsigned w = 0; w < SLC_WAYS; w++) begin
        tag_wr_row[w].rrip = p3_q.aged[w];
      end
      tag_wr_row[p3_q.vic_way] = '{
          valid: 1'b1,
          dirty: dec_fill_dirty,
          tag: shn_slc_tag(p3_q.pass.line),
          part_id: p3_q.pass.part_id,
          rrip: 2'd2
      };
    end
    if (p3_flush && p3_q.clean_any) begin
      tag_wr_row[p3_q.clean_way].valid = 1'b0;
    end
    if (dec_discard) begin
      tag_wr_row[p3_q.hit_way].valid = 1'b0;
    end
  end

  assign tag_wr_valid = (p3_poc && (dec_touch || dec_mark_dirty || dec_clean || dec_fill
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

  assign excl_valid_o   = p3_poc && (dec_excl_set || dec_excl_clear);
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

  // The monitor compare is started in P1, so that the monitor unit can register it
  assign excl_next_line_o = p1_pass_q.line;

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
  assign p3_lookup = p3_poc && (dec_res.replay == RPL_NONE) && (p3_q.pass.kind != PASS_COMPLETE);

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
    evt_d.set_stall = p0_valid && p0_interlock;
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

  // A pass in P3 may send any side request, so it opens the clocks of the units that take them
  assign side_wake_o = stage_q[2].valid;

  assign busy_o = (stage_q[0].valid || stage_q[1].valid || stage_q[2].valid) || res_valid_q
                || (evt_q != '0) || tag_busy || !init_done_o || (turn_valid_q && !turn_held)
                || (!turn_valid_q && bi_wait_any);


  // Assertions

  `SHN_ASSERT(a_one_result, pass_valid_i && pass_ready_o |-> ##4 res_valid_o && (res_o.trk == $past
                            (pass_i.trk, 4)), clk_i, rst_ni)
  `SHN_ASSERT(a_result_has_pass, res_valid_o |-> $past(pass_valid_i && pass_ready_o, 4), clk_i,
              rst_ni)
  `SHN_ASSERT(a_one_grant, $onehot0({pass_ready_o, flush_ready_o, scrub_ready_o}), clk_i, rst_ni)
  `SHN_ASSERT(a_pass_ready_go, pass_ready_o == (p0_go && (p0_client == CLIENT_POC)), clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_flush_hold, flush_valid_i, flush_ready_o, {flush_set_i, flush_grp_i},
                        clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_scrub_hold, scrub_valid_i, scrub_ready_o, scrub_set_i, clk_i, rst_ni)
  `SHN_ASSERT(a_bi_avail, bi_req_valid_o |-> bi_avail_i, clk_i, rst_ni)
  // The exclusive match is registered for the pass in P1, so P2 must never hold a pass while P1
  // moves on
  `SHN_ASSERT(a_p1_p2_together, stage_q[1].valid |-> ($past(stage_q[0].valid)
              && (p2_pass_q.line == $past(excl_next_line_o))) ##1 stage_q[2].valid, clk_i, rst_ni)
  `SHN_ASSERT(a_one_dec, !(dec_discard && dec_part_dec), clk_i, rst_ni)
  `SHN_ASSERT(
      a_flush_req_dirty,
      flush_req |-> p3_vic_entry.valid && p3_vic_entry.dirty && !p3_q.slc_lock[p3_q.vic_way] && (p3_q.vic_way[WAY_W-1-:2] == p3_q.grp),
      clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_room, wbq_alloc_valid_o |-> !wbq_full_i, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_last_kept, wbq_alloc_valid_o && (p3_q.pass.cls != CLS_BACK_INV)
              |-> !wbq_nearly_full_i, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_turn_kept, wbq_alloc_valid_o && p3_bi && wbq_nearly_full_i && bi_wait_any
              |-> turn_mine, clk_i, rst_ni)
  // A holder that finds a free entry never replays for want of one. Other replays may still hit it.
  `SHN_ASSERT(a_wbq_turn_taken, p3_poc && p3_bi && turn_mine && !wbq_full_i
              |-> dec_res.replay != RPL_WBQ_FULL, clk_i, rst_ni)
  // A turn names a waiting tracker, except in the one cycle after its holder is served
  // Each advance lands on the first waiter after the old holder, by tracker number
  `SHN_ASSERT(a_wbq_turn_advance, turn_moved_q |-> turn_valid_q && turn_pool_q[turn_q]
              && !turn_skipped, clk_i, rst_ni)
  `SHN_ASSERT(a_wbq_turn_waits, turn_valid_q && !bi_wait_q[turn_q]
              |=> !turn_valid_q || bi_wait_q[turn_q], clk_i, rst_ni)
  // A later pass finds a dirty victim in the queue from the cycle its tag is written
  `SHN_ASSERT(a_wbq_victim_with_tag, p3_poc && dec_res.evict_dirty
              |-> wbq_alloc_valid_o && dec_wbq_victim && tag_wr_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_victim_unlocked, dec_fill |-> !p3_q.slc_lock[p3_q.vic_way] && p3_q.vic_found,
              clk_i, rst_ni)
  `SHN_ASSERT(a_sf_alloc_unlocked, sf_upd_valid_o && !p3_q.sf_hit |-> !p3_q.sf_vic_none, clk_i,
              rst_ni)
  `SHN_ASSERT(a_sf_pass_pairs, sf_lk_valid_o && sf_lk_ready_i |-> pass_ready_o, clk_i, rst_ni)
  `SHN_ASSERT(
      a_replay_quiet,
      p3_poc && (dec_res.replay != RPL_NONE) |-> !sf_upd_valid_o && !bi_req_valid_o && !wbq_alloc_valid_o && !tag_wr_valid && !part_inc_valid_o,
      clk_i, rst_ni)

  // No two passes in P1..P3 share an SLC set, nor two tracker passes an SF set
  for (genvar a = 0; a < N_STAGE; a++) begin : g_interlock
    for (genvar b = a + 1; b < N_STAGE; b++) begin : g_pair
      `SHN_ASSERT_NEVER(a_set_distinct,
                        stage_q[a].valid && stage_q[b].valid
                        && ((stage_q[a].slc_set == stage_q[b].slc_set)
                        || ((stage_q[a].client == CLIENT_POC) && (stage_q[b].client == CLIENT_POC)
                        && (stage_q[a].sf_set == stage_q[b].sf_set))),
                        clk_i, rst_ni)
    end
  end

endmodule
