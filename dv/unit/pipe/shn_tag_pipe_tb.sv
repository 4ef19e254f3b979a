// Tag pipeline with its snoop filter, and simple hazard-CAM and write-back-queue searches
module shn_tag_pipe_tb
  import shn_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  shn_cfg_t                                   cfg_i,
    output logic                                       init_done_o,
    input  logic                                       pass_valid_i,
    input  shn_pass_req_t                              pass_i,
    output logic                                       pass_ready_o,
    output logic                                       res_valid_o,
    output shn_pass_res_t                              res_o,
    input  shn_trk_lock_t  [    N_TRK-1:0]             trk_lock_i,
    input  logic           [    N_TRK-1:0]             trk_busy_i,
    input  logic           [    N_TRK-1:0][LINE_W-1:0] trk_line_i,
    output logic           [          1:0]             vcam_valid_o,
    output logic           [          1:0]             vcam_hit_o,
    input  logic                                       pass_demoted_i,
    output logic           [   PART_W-1:0]             part_lk_id_o,
    input  shn_part_info_t                             part_lk_info_i,
    output logic                                       part_inc_valid_o,
    output logic           [   PART_W-1:0]             part_inc_id_o,
    output logic                                       part_dec_valid_o,
    output logic           [   PART_W-1:0]             part_dec_id_o,
    input  logic           [    N_WBQ-1:0]             wbq_valid_i,
    input  logic           [    N_WBQ-1:0][LINE_W-1:0] wbq_line_i,
    output logic                                       wbq_alloc_valid_o,
    output shn_wbq_alloc_t                             wbq_alloc_o,
    input  logic           [    WBQ_W-1:0]             wbq_alloc_idx_i,
    input  logic                                       wbq_full_i,
    input  logic                                       wbq_nearly_full_i,
    output logic                                       bi_req_valid_o,
    output shn_trk_alloc_t                             bi_req_o,
    input  logic                                       bi_avail_i,
    output logic                                       excl_valid_o,
    output shn_excl_op_e                               excl_op_o,
    output logic           [     CL_W-1:0]             excl_cluster_o,
    output logic           [   LINE_W-1:0]             excl_line_o,
    input  logic                                       excl_pass_i,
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
    output logic                                       sf_upd_valid_o,
    output logic           [   LINE_W-1:0]             sf_upd_line_o,
    output logic           [    WAY_W-1:0]             sf_upd_way_o,
    output shn_sf_entry_t                              sf_upd_entry_o,
    output logic           [         11:0]             evt_o,
    output logic                                       busy_o
);

  logic                                    sf_lk_valid;
  logic                                    sf_lk_ready;
  logic          [SF_WAYS-1:0]             sf_lock_mask;
  logic                                    sf_lk_hit;
  logic          [  WAY_W-1:0]             sf_lk_way;
  shn_sf_entry_t                           sf_lk_entry;
  logic                                    sf_lk_all_used;
  logic                                    sf_vic_valid;
  logic                                    sf_vic_none;
  logic          [  WAY_W-1:0]             sf_vic_way;
  shn_sf_entry_t                           sf_vic_entry;
  logic          [ LINE_W-1:0]             sf_vic_line;
  logic                                    sf_init_done;
  logic                                    sf_busy;
  logic                                    pipe_busy;
  logic          [        1:0][LINE_W-1:0] vcam_line;
  logic          [ LINE_W-1:0]             wbq_search_line;
  logic                                    wbq_search_hit;

  // Hazard CAM; a victim is never the pass's own line, so its own tracker needs no exclusion
  always_comb begin
    vcam_hit_o = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (trk_busy_i[t] && (trk_line_i[t] == vcam_line[k])) begin
          vcam_hit_o[k] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    wbq_search_hit = 1'b0;
    for (int unsigned q = 0; q < N_WBQ; q++) begin
      if (wbq_valid_i[q] && (wbq_line_i[q] == wbq_search_line)) begin
        wbq_search_hit = 1'b1;
      end
    end
  end

  shn_tag_pipe u_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .tag_pwr_i         (PWR_ON),
      .init_done_o       (init_done_o),
      .pass_valid_i      (pass_valid_i),
      .pass_i            (pass_i),
      .pass_ready_o      (pass_ready_o),
      .res_valid_o       (res_valid_o),
      .res_o             (res_o),
      .trk_lock_i        (trk_lock_i),
      .vcam_valid_o      (vcam_valid_o),
      .vcam_line_o       (vcam_line),
      .vcam_hit_i        (vcam_hit_o),
      .pass_demoted_i    (pass_demoted_i),
      .sf_lk_valid_o     (sf_lk_valid),
      .sf_lk_ready_i     (sf_lk_ready),
      .sf_lock_mask_o    (sf_lock_mask),
      .sf_lk_hit_i       (sf_lk_hit),
      .sf_lk_way_i       (sf_lk_way),
      .sf_lk_entry_i     (sf_lk_entry),
      .sf_lk_all_used_i  (sf_lk_all_used),
      .sf_vic_valid_i    (sf_vic_valid),
      .sf_vic_none_i     (sf_vic_none),
      .sf_vic_way_i      (sf_vic_way),
      .sf_vic_entry_i    (sf_vic_entry),
      .sf_vic_line_i     (sf_vic_line),
      .sf_upd_valid_o    (sf_upd_valid_o),
      .sf_upd_line_o     (sf_upd_line_o),
      .sf_upd_way_o      (sf_upd_way_o),
      .sf_upd_entry_o    (sf_upd_entry_o),
      .sf_init_done_i    (sf_init_done),
      .part_lk_id_o      (part_lk_id_o),
      .part_lk_info_i    (part_lk_info_i),
      .part_inc_valid_o  (part_inc_valid_o),
      .part_inc_id_o     (part_inc_id_o),
      .part_dec_valid_o  (part_dec_valid_o),
      .part_dec_id_o     (part_dec_id_o),
      .wbq_search_line_o (wbq_search_line),
      .wbq_search_hit_i  (wbq_search_hit),
      .wbq_alloc_valid_o (wbq_alloc_valid_o),
      .wbq_alloc_o       (wbq_alloc_o),
      .wbq_alloc_idx_i   (wbq_alloc_idx_i),
      .wbq_full_i        (wbq_full_i),
      .wbq_nearly_full_i (wbq_nearly_full_i),
      .bi_req_valid_o    (bi_req_valid_o),
      .bi_req_o          (bi_req_o),
      .bi_avail_i        (bi_avail_i),
      .excl_valid_o      (excl_valid_o),
      .excl_op_o         (excl_op_o),
      .excl_cluster_o    (excl_cluster_o),
      .excl_line_o       (excl_line_o),
      .excl_next_line_o  (),
      .excl_next_match_i ({N_CLUSTER{excl_pass_i}}),
      .grp_closed_i      (grp_closed_i),
      .grp_off_i         (grp_off_i),
      .flush_valid_i     (flush_valid_i),
      .flush_set_i       (flush_set_i),
      .flush_grp_i       (flush_grp_i),
      .flush_ready_o     (flush_ready_o),
      .flush_done_valid_o(flush_done_valid_o),
      .flush_done_whole_o(flush_done_whole_o),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_set_i       (scrub_set_i),
      .scrub_ready_o     (scrub_ready_o),
      .scrub_res_valid_o (scrub_res_valid_o),
      .scrub_res_ways_o  (scrub_res_ways_o),
      .evt_hit_o         (evt_o[0]),
      .evt_miss_o        (evt_o[1]),
      .evt_read_hit_o    (evt_o[2]),
      .evt_read_miss_o   (evt_o[3]),
      .evt_fill_o        (evt_o[4]),
      .evt_evict_o       (evt_o[5]),
      .evt_sf_alloc_o    (evt_o[6]),
      .evt_sf_bi_o       (evt_o[7]),
      .evt_pass_o        (evt_o[8]),
      .evt_replay_o      (evt_o[9]),
      .evt_set_stall_o   (evt_o[10]),
      .evt_complete_o    (evt_o[11]),
      .turn_wake_valid_o (),
      .turn_wake_trk_o   (),
      .side_wake_o       (),
      .busy_o            (pipe_busy)
  );

  shn_snoop_filter u_sf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sf_pwr_i   (PWR_ON),
      .lk_valid_i (sf_lk_valid),
      .lk_ready_o (sf_lk_ready),
      .lk_line_i  (pass_i.line),
      .lock_mask_i(sf_lock_mask),
      .lk_hit_o   (sf_lk_hit),
      .lk_way_o   (sf_lk_way),
      .lk_entry_o (sf_lk_entry),
      .lk_all_used_o (sf_lk_all_used),
      .vic_valid_o(sf_vic_valid),
      .vic_none_o (sf_vic_none),
      .vic_way_o  (sf_vic_way),
      .vic_entry_o(sf_vic_entry),
      .vic_line_o (sf_vic_line),
      .upd_valid_i(sf_upd_valid_o),
      .upd_line_i (sf_upd_line_o),
      .upd_way_i  (sf_upd_way_o),
      .upd_entry_i(sf_upd_entry_o),
      .init_done_o(sf_init_done),
      .busy_o     (sf_busy)
  );

  assign busy_o = pipe_busy || sf_busy;

endmodule
