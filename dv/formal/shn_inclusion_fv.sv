// The pipeline's decision keeps the snoop filter inclusive: every cluster that gets or keeps a
// copy is present in the entry written, a holder leaves it only through an invalidating snoop
// (or its own copy-back or eviction), and a replaced entry is back-invalidated
module shn_inclusion_fv
  import shn_pkg::*;
(
    input logic                 clk_i,
    input logic                 dmt_en_i,
    input logic                 dct_en_i,
    input logic                 instr_alloc_en_i,
    input logic [SLC_SET_W-1:0] slc_set_i,
    input logic [ SF_SET_W-1:0] sf_set_i,
    input logic                 slc_hit_i,
    input logic [    WAY_W-1:0] slc_hit_way_i,
    input logic                 slc_vic_found_i,
    input logic [    WAY_W-1:0] slc_vic_way_i,
    input logic                 slc_vic_shut_i,
    input logic                 sf_hit_i,
    input logic [    WAY_W-1:0] sf_way_i,
    input shn_pass_req_t        pass_i,
    input shn_trk_lock_t        own_lock_i,
    input shn_tag_entry_t       slc_hit_entry_i,
    input shn_tag_entry_t       slc_vic_entry_i,
    input shn_sf_entry_t        sf_entry_i,
    input logic                 sf_all_used_i,
    input logic                 sf_vic_valid_i,
    input logic                 sf_vic_none_i,
    input logic [    WAY_W-1:0] sf_vic_way_i,
    input logic [          1:0] vcam_hit_i,
    input logic                 demoted_i,
    input logic                 wbq_hit_i,
    input logic                 wbq_full_i,
    input logic [    WBQ_W-1:0] wbq_idx_i,
    input logic                 bi_avail_i,
    input logic                 excl_pass_i
);

  shn_pass_res_t        res;
  logic                 slc_touch;
  logic                 slc_fill;
  logic                 slc_fill_dirty;
  logic                 slc_mark_dirty;
  logic                 sf_upd_valid;
  logic [    WAY_W-1:0] sf_upd_way;
  shn_sf_entry_t        sf_upd_entry;
  logic                 bi_valid;
  logic                 wbq_valid;
  logic                 wbq_victim;
  logic                 part_inc;
  logic                 part_dec;
  logic                 slc_discard;
  logic                 excl_set;
  logic                 excl_clear;
  logic                 evict;
  logic                 sf_alloc;

  shn_pipe_decide u_decide (
      .dmt_en_i        (dmt_en_i),
      .dct_en_i        (dct_en_i),
      .instr_alloc_en_i(instr_alloc_en_i),
      .slc_set_i       (slc_set_i),
      .sf_set_i        (sf_set_i),
      .slc_hit_i       (slc_hit_i),
      .slc_hit_way_i   (slc_hit_way_i),
      .slc_vic_found_i (slc_vic_found_i),
      .slc_vic_way_i   (slc_vic_way_i),
      .slc_vic_shut_i  (slc_vic_shut_i),
      .sf_hit_i        (sf_hit_i),
      .sf_way_i        (sf_way_i),
      .pass_i          (pass_i),
      .own_lock_i      (own_lock_i),
      .slc_hit_entry_i (slc_hit_entry_i),
      .slc_vic_entry_i (slc_vic_entry_i),
      .sf_entry_i      (sf_entry_i),
      .sf_all_used_i   (sf_all_used_i),
      .sf_vic_valid_i  (sf_vic_valid_i),
      .sf_vic_none_i   (sf_vic_none_i),
      .sf_vic_way_i    (sf_vic_way_i),
      .vcam_hit_i      (vcam_hit_i),
      .demoted_i       (demoted_i),
      .wbq_hit_i       (wbq_hit_i),
      .wbq_full_i      (wbq_full_i),
      .wbq_idx_i       (wbq_idx_i),
      .bi_avail_i      (bi_avail_i),
      .excl_pass_i     (excl_pass_i),
      .res_o           (res),
      .slc_touch_o     (slc_touch),
      .slc_fill_o      (slc_fill),
      .slc_fill_dirty_o(slc_fill_dirty),
      .slc_mark_dirty_o(slc_mark_dirty),
      .sf_upd_valid_o  (sf_upd_valid),
      .sf_upd_way_o    (sf_upd_way),
      .sf_upd_entry_o  (sf_upd_entry),
      .bi_valid_o      (bi_valid),
      .wbq_valid_o     (wbq_valid),
      .wbq_victim_o    (wbq_victim),
      .part_inc_o      (part_inc),
      .part_dec_o      (part_dec),
      .slc_discard_o   (slc_discard),
      .excl_set_o      (excl_set),
      .excl_clear_o    (excl_clear),
      .evict_o         (evict),
      .sf_alloc_o      (sf_alloc)
  );

  logic                 is_cluster;
  logic [N_CLUSTER-1:0] req_bit;
  logic [N_CLUSTER-1:0] old_present;
  logic [N_CLUSTER-1:0] new_present;
  logic [N_CLUSTER-1:0] invalidated;
  logic [N_CLUSTER-1:0] declined;
  logic                 inval_snoop;
  logic                 first_pass;
  logic                 granted;

  assign is_cluster = pass_i.src_id < NID_W'(N_CLUSTER);
  assign req_bit = is_cluster ? (N_CLUSTER'(1) << pass_i.src_id[CL_W-1:0]) : '0;
  assign old_present = (sf_hit_i && sf_entry_i.valid) ? sf_entry_i.presence : '0;
  assign new_present = sf_upd_entry.valid ? sf_upd_entry.presence : '0;
  assign inval_snoop = res.snp_valid && (res.snp_op inside {SNP_UNIQUE, SNP_CLEAN_INVALID,
                       SNP_MAKE_INVALID, SNP_UNIQUE_FWD});
  // A stash target that declined answered SnpStash with I, so it holds no copy and may leave
  assign declined = ((pass_i.kind == PASS_COMPLETE) && !pass_i.stash_accepted
                     && (pass_i.opcode inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}))
                    ? (N_CLUSTER'(1) << pass_i.stash_target) : '0;
  assign invalidated = (inval_snoop ? res.snp_targets : '0) | declined;
  assign first_pass = pass_i.kind != PASS_COMPLETE;
  assign granted = is_cluster && (pass_i.cls inside {CLS_READ, CLS_READ_UNIQUE})
                   && (res.grant.state != ST_I);

  logic requester_tracked;
  logic holders_kept;
  logic same_way;
  logic victim_invalidated;
  logic replay_clean;

  // A read that grants a cluster a copy writes an entry naming it
  assign requester_tracked = !(first_pass && (res.replay == RPL_NONE) && granted)
                             || (sf_upd_valid && sf_upd_entry.valid && ((new_present & req_bit) != '0));
  // Another holder leaves the entry only by an invalidating snoop or a declined stash
  assign holders_kept = !((res.replay == RPL_NONE) && sf_upd_valid && sf_hit_i && (sf_upd_way == sf_way_i))
                        || ((old_present & ~req_bit & ~invalidated & ~new_present) == '0);
  // An entry that was hit is rewritten in its own way
  assign same_way = !((res.replay == RPL_NONE) && sf_upd_valid && sf_hit_i) || (sf_upd_way == sf_way_i);
  // An entry that takes a victim's way sends the victim's holders a back-invalidation
  assign victim_invalidated = !((res.replay == RPL_NONE) && sf_upd_valid && !sf_hit_i && sf_vic_valid_i
                                && (sf_upd_way == sf_vic_way_i) && sf_upd_entry.valid) || bi_valid;
  // A replayed pass changes nothing
  assign replay_clean = (res.replay == RPL_NONE) || (!sf_upd_valid && !bi_valid && !wbq_valid);

`ifdef FORMAL
  always_comb begin
    a_requester_tracked : assert (requester_tracked);
    a_holders_kept : assert (holders_kept);
    a_same_way : assert (same_way);
    a_victim_invalidated : assert (victim_invalidated);
    a_replay_clean : assert (replay_clean);
  end
`else
  a_sva_requester_tracked :
  assert property (@(posedge clk_i) requester_tracked);
  a_sva_holders_kept :
  assert property (@(posedge clk_i) holders_kept);
  a_sva_same_way :
  assert property (@(posedge clk_i) same_way);
  a_sva_victim_invalidated :
  assert property (@(posedge clk_i) victim_invalidated);
  a_sva_replay_clean :
  assert property (@(posedge clk_i) replay_clean);
`endif

endmodule
