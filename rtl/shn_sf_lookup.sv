// Snoop filter lookup: compare, NRU victim choice and row update beside the set array
//
// A lookup accepted at P0 has its row registered at the end of P1. In P2 the compare and the
// victim choice (under the pipeline's lock mask of that cycle) run on the registered row, and the
// row is kept for P3, where the pipeline's update of one way is merged into it and NRU bits are
// cleared when needed before the whole row goes back to the array.
module shn_sf_lookup
  import shn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        lk_valid_i,
    input  logic                        lk_ready_i,
    input  logic          [ LINE_W-1:0] lk_line_i,
    output logic          [SF_SET_W-1:0] lk_set_o,
    input  logic          [ SF_WAYS-1:0] lock_mask_i,
    output logic                        lk_hit_o,
    output logic          [  WAY_W-1:0] lk_way_o,
    output shn_sf_entry_t               lk_entry_o,
    output logic                        lk_all_used_o,
    output logic                        vic_valid_o,
    output logic                        vic_none_o,
    output logic          [  WAY_W-1:0] vic_way_o,
    output shn_sf_entry_t               vic_entry_o,
    output logic          [ LINE_W-1:0] vic_line_o,
    input  logic                        upd_valid_i,
    input  logic          [ LINE_W-1:0] upd_line_i,
    input  logic          [  WAY_W-1:0] upd_way_i,
    input  shn_sf_entry_t               upd_entry_i,
    output logic          [SF_SET_W-1:0] upd_set_o,
    output shn_sf_row_t                 upd_row_o,
    input  shn_sf_row_t                 rd_row_i,
    input  logic                        array_busy_i,
    output logic                        busy_o
);

  `include "shn_assert.svh"

  // Set index of the lookup and of the update
  logic lk_fire;

  assign lk_set_o  = shn_sf_set(lk_line_i);
  assign upd_set_o = shn_sf_set(upd_line_i);
  assign lk_fire   = lk_valid_i && lk_ready_i;

  // Stage registers
  logic                       s1_valid_q;
  logic        [  LINE_W-1:0] s1_line_q;
  logic                       s2_valid_q;
  logic        [  LINE_W-1:0] s2_line_q;
  shn_sf_row_t                s2_row_q;
  logic                       s3_valid_q;
  logic        [SF_SET_W-1:0] s3_set_q;
  shn_sf_row_t                s3_row_q;
  logic        [ SF_WAYS-1:0] s3_others_used_q;
  logic        [ SF_WAYS-1:0] others_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= lk_fire;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_fire) begin
      s1_line_q <= lk_line_i;
    end
    if (s1_valid_q) begin
      s2_line_q <= s1_line_q;
      s2_row_q  <= rd_row_i;
    end
    if (s2_valid_q) begin
      s3_set_q         <= shn_sf_set(s2_line_q);
      s3_row_q         <= s2_row_q;
      s3_others_used_q <= others_used;
    end
  end

  // Compare
  logic [ SF_WAYS-1:0] hit_vec;
  logic [ SF_WAYS-1:0] valid_vec;
  logic [ SF_WAYS-1:0] nru_vec;
  logic [SF_TAG_W-1:0] s2_tag;

  assign s2_tag = shn_sf_tag(s2_line_q);

  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      valid_vec[w] = s2_row_q[w].valid;
      nru_vec[w]   = s2_row_q[w].nru;
      hit_vec[w]   = s2_row_q[w].valid && (s2_row_q[w].tag == s2_tag);
    end
  end

  logic [WAY_W-1:0] hit_way;

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      if (hit_vec[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end

  assign lk_hit_o   = s2_valid_q && (hit_vec != '0);
  assign lk_way_o   = hit_way;
  assign lk_entry_o = s2_row_q[hit_way];

  // Every valid entry has its bit set, so rewriting any of them clears the others
  assign lk_all_used_o = s2_valid_q && ((valid_vec & ~nru_vec) == '0);

  // Victim: a free way, else the lowest unlocked way with nru clear, else the lowest unlocked way
  logic [SF_WAYS-1:0] free_vec;
  logic [SF_WAYS-1:0] cand_vec;
  logic [SF_WAYS-1:0] old_vec;
  logic [  WAY_W-1:0] vic_way;
  logic               set_full;

  assign free_vec = ~valid_vec;
  assign cand_vec = valid_vec & ~lock_mask_i;
  assign old_vec  = cand_vec & ~nru_vec;
  assign set_full = (free_vec == '0);

  always_comb begin
    vic_way = '0;
    if (!set_full) begin
      for (int w = SF_WAYS - 1; w >= 0; w--) begin
        if (free_vec[w]) begin
          vic_way = WAY_W'(w);
        end
      end
    end else if (old_vec != '0) begin
      for (int w = SF_WAYS - 1; w >= 0; w--) begin
        if (old_vec[w]) begin
          vic_way = WAY_W'(w);
        end
      end
    end else begin
      for (int w = SF_WAYS - 1; w >= 0; w--) begin
        if (cand_vec[w]) begin
          vic_way = WAY_W'(w);
        end
      end
    end
  end

  assign vic_valid_o = s2_valid_q && (hit_vec == '0) && set_full;
  assign vic_none_o  = vic_valid_o && (cand_vec == '0);
  assign vic_way_o   = vic_way;
  assign vic_entry_o = s2_row_q[vic_way];
  assign vic_line_o  = shn_sf_line(shn_sf_set(s2_line_q), s2_row_q[vic_way].tag);

  // Update: merge the entry, then clear every other nru bit once all valid entries have it. Whether
  // every valid entry but one already has its bit is worked out in P2, so that P3 only selects the
  // way being written.
  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      others_used[w] = 1'b1;
      for (int unsigned v = 0; v < SF_WAYS; v++) begin
        if ((v != w) && s2_row_q[v].valid && !s2_row_q[v].nru) begin
          others_used[w] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    upd_row_o = s3_row_q;
    upd_row_o[upd_way_i] = upd_entry_i;
    if (upd_entry_i.valid && upd_entry_i.nru && s3_others_used_q[upd_way_i]) begin
      for (int unsigned w = 0; w < SF_WAYS; w++) begin
        if (WAY_W'(w) != upd_way_i) begin
          upd_row_o[w].nru = 1'b0;
        end
      end
    end
  end

  assign busy_o = array_busy_i || s1_valid_q || s2_valid_q || s3_valid_q;

  // Invariants
  `SHN_ASSERT(a_one_hit, s2_valid_q |-> $onehot0(hit_vec), clk_i, rst_ni)
  `SHN_ASSERT(a_upd_in_p3, upd_valid_i |-> s3_valid_q && (shn_sf_set(upd_line_i) == s3_set_q),
              clk_i, rst_ni)
  `SHN_ASSERT(a_upd_tag, upd_valid_i && upd_entry_i.valid |-> upd_entry_i.tag == shn_sf_tag(
                         upd_line_i), clk_i, rst_ni)
  `SHN_ASSERT(a_victim_unlocked, vic_valid_o && !vic_none_o |-> !lock_mask_i[vic_way_o], clk_i,
              rst_ni)
  `SHN_ASSERT(a_free_way_free, s2_valid_q && !set_full |-> !valid_vec[vic_way_o], clk_i, rst_ni)
  `SHN_ASSERT(a_victim_line, vic_valid_o |-> shn_sf_set(vic_line_o) == shn_sf_set(s2_line_q),
              clk_i, rst_ni)

endmodule
