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

  logic                     p2_hit;
  logic [   WAY_W-1:0]      p2_hit_way;
  logic                     p2_vic_found;
  logic [   WAY_W-1:0]      p2_vic_way;
  logic [  LINE_W-1:0]      p2_vic_line;
  logic [SLC_WAYS-1:0][1:0] p2_aged;
  logic [   WAY_W-1:0]      p2_clean_way;
  logic                     p2_clean_any;
  logic                     p2_dirty_any;
  logic                     p2_flush_whole;
  logic                     p2_flush;

  assign p2_flush = (stage_q[1].client == CLIENT_FLUSH);

  shn_tag_compare u_compare (
      .row_i       (p2_row_q),
      .line_i      (p2_pass_q.line),
      .part_id_i   (p2_pass_q.part_id),
      .part_i      (p2_part_q),
      .slc_lock_i  (p2_slc_lock_q),
      .slc_set_i   (stage_q[1].slc_set),
      .grp_closed_i(grp_closed),
      .grp_off_i   (grp_off_i),
      .flush_i     (p2_flush),
      .grp_i       (p2_grp_q),
      .hit_o       (p2_hit),
      .hit_way_o   (p2_hit_way),
      .vic_found_o (p2_vic_found),
      .vic_way_o   (p2_vic_way),
      .vic_line_o  (p2_vic_line),
      .rrip_o      (p2_aged),
      .clean_way_o (p2_clean_way),
      .clean_any_o (p2_clean_any),
      .dirty_any_o (p2_dirty_any),
      .whole_o     (p2_flush_whole)
  );

  // P3 and P4
  logic commit_busy;

  shn_pipe_commit u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dmt_en_i          (cfg_i.dmt_en),
      .dct_en_i          (cfg_i.dct_en),
      .instr_alloc_en_i  (cfg_i.instr_alloc_en),
      .p2_valid_i        (stage_q[1].valid),
      .p2_pass_i         (p2_pass_q),
      .p2_grp_i          (p2_grp_q),
      .p2_row_i          (p2_row_q),
      .p2_slc_lock_i     (p2_slc_lock_q),
      .p2_own_lock_i     (p2_own_lock_q),
      .p2_hit_i          (p2_hit),
      .p2_hit_way_i      (p2_hit_way),
      .p2_vic_found_i    (p2_vic_found),
      .p2_vic_way_i      (p2_vic_way),
      .p2_vic_line_i     (p2_vic_line),
      .p2_aged_i         (p2_aged),
      .p2_clean_way_i    (p2_clean_way),
      .p2_clean_any_i    (p2_clean_any),
      .p2_dirty_any_i    (p2_dirty_any),
      .p2_flush_whole_i  (p2_flush_whole),
      .sf_lk_hit_i       (sf_lk_hit_i),
      .sf_lk_way_i       (sf_lk_way_i),
      .sf_lk_entry_i     (sf_lk_entry_i),
      .sf_lk_all_used_i  (sf_lk_all_used_i),
      .sf_vic_valid_i    (sf_vic_valid_i),
      .sf_vic_none_i     (sf_vic_none_i),
      .sf_vic_way_i      (sf_vic_way_i),
      .sf_vic_entry_i    (sf_vic_entry_i),
      .sf_vic_line_i     (sf_vic_line_i),
      .wbq_search_hit_i  (wbq_search_hit_i),
      .excl_next_match_i (excl_next_match_i),
      .p3_poc_i          (stage_q[2].valid && (stage_q[2].client == CLIENT_POC)),
      .p3_flush_i        (stage_q[2].valid && (stage_q[2].client == CLIENT_FLUSH)),
      .p3_scrub_i        (stage_q[2].valid && (stage_q[2].client == CLIENT_SCRUB)),
      .p3_slc_set_i      (stage_q[2].slc_set),
      .p3_sf_set_i       (stage_q[2].sf_set),
      .grp_closed_i      (grp_closed),
      .grp_off_i         (grp_off_i),
      .set_stall_i       (p0_valid && p0_interlock),
      .vcam_valid_o      (vcam_valid_o),
      .vcam_line_o       (vcam_line_o),
      .vcam_pass_o       (vcam_pass_o),
      .vcam_hit_i        (vcam_hit_i),
      .pass_demoted_i    (pass_demoted_i),
      .tag_wr_valid_o    (tag_wr_valid),
      .tag_wr_row_o      (tag_wr_row),
      .res_valid_o       (res_valid_o),
      .res_o             (res_o),
      .sf_upd_valid_o    (sf_upd_valid_o),
      .sf_upd_line_o     (sf_upd_line_o),
      .sf_upd_way_o      (sf_upd_way_o),
      .sf_upd_entry_o    (sf_upd_entry_o),
      .part_inc_valid_o  (part_inc_valid_o),
      .part_inc_id_o     (part_inc_id_o),
      .part_dec_valid_o  (part_dec_valid_o),
      .part_dec_id_o     (part_dec_id_o),
      .wbq_alloc_valid_o (wbq_alloc_valid_o),
      .wbq_alloc_o       (wbq_alloc_o),
      .wbq_alloc_grp_o   (wbq_alloc_grp_o),
      .wbq_alloc_idx_i   (wbq_alloc_idx_i),
      .wbq_full_i        (wbq_full_i),
      .wbq_nearly_full_i (wbq_nearly_full_i),
      .turn_wake_valid_o (turn_wake_valid_o),
      .turn_wake_trk_o   (turn_wake_trk_o),
      .bi_req_valid_o    (bi_req_valid_o),
      .bi_req_o          (bi_req_o),
      .bi_avail_i        (bi_avail_i),
      .excl_valid_o      (excl_valid_o),
      .excl_op_o         (excl_op_o),
      .excl_cluster_o    (excl_cluster_o),
      .excl_line_o       (excl_line_o),
      .flush_done_valid_o(flush_done_valid_o),
      .flush_done_whole_o(flush_done_whole_o),
      .scrub_res_valid_o (scrub_res_valid_o),
      .scrub_res_ways_o  (scrub_res_ways_o),
      .evt_hit_o         (evt_hit_o),
      .evt_miss_o        (evt_miss_o),
      .evt_read_hit_o    (evt_read_hit_o),
      .evt_read_miss_o   (evt_read_miss_o),
      .evt_fill_o        (evt_fill_o),
      .evt_evict_o       (evt_evict_o),
      .evt_sf_alloc_o    (evt_sf_alloc_o),
      .evt_sf_bi_o       (evt_sf_bi_o),
      .evt_pass_o        (evt_pass_o),
      .evt_replay_o      (evt_replay_o),
      .evt_complete_o    (evt_complete_o),
      .evt_set_stall_o   (evt_set_stall_o),
      .busy_o            (commit_busy)
  );

  assign vcam_next_trk_o = p2_pass_q.trk;

  // The monitor compare is started in P1, so that the monitor unit can register it
  assign excl_next_line_o = p1_pass_q.line;

  // A pass in P3 may send any side request, so it opens the clocks of the units that take them
  assign side_wake_o = stage_q[2].valid;

  assign busy_o = (stage_q[0].valid || stage_q[1].valid || stage_q[2].valid) || commit_busy
                || tag_busy || !init_done_o;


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
  // The exclusive match is registered for the pass in P1, so P2 must never hold a pass while P1
  // moves on
  `SHN_ASSERT(a_p1_p2_together, stage_q[1].valid |-> ($past(stage_q[0].valid)
                                && (p2_pass_q.line == $past(excl_next_line_o)
                                )) ##1 stage_q[2].valid, clk_i, rst_ni)
  `SHN_ASSERT(a_sf_pass_pairs, sf_lk_valid_o && sf_lk_ready_i |-> pass_ready_o, clk_i, rst_ni)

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
