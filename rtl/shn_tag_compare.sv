// P2 of the tag pipeline: tag compare, victim choice and flush choice over one SLC set
//
// A tracker pass compares its tag with every way and picks an RRIP victim among the ways it may
// fill. A flush pass picks one clean way to invalidate and the lowest dirty way to hand to a flush
// tracker, and it carries the dirty way where a tracker pass carries its victim.
module shn_tag_compare
  import shn_pkg::*;
(
    input  shn_tag_row_t                        row_i,
    input  logic           [   LINE_W-1:0]      line_i,
    input  logic           [   PART_W-1:0]      part_id_i,
    input  shn_part_info_t                      part_i,
    input  logic           [ SLC_WAYS-1:0]      slc_lock_i,
    input  logic           [SLC_SET_W-1:0]      slc_set_i,
    input  logic           [ N_WAYGRP-1:0]      grp_closed_i,
    input  logic           [ N_WAYGRP-1:0]      grp_off_i,
    input  logic                                flush_i,
    input  logic           [          1:0]      grp_i,
    output logic                                hit_o,
    output logic           [    WAY_W-1:0]      hit_way_o,
    output logic                                vic_found_o,
    output logic           [    WAY_W-1:0]      vic_way_o,
    output logic           [   LINE_W-1:0]      vic_line_o,
    output logic           [ SLC_WAYS-1:0][1:0] rrip_o,
    output logic           [    WAY_W-1:0]      clean_way_o,
    output logic                                clean_any_o,
    output logic                                dirty_any_o,
    output logic                                whole_o
);

  // Tag compare
  logic [ SLC_WAYS-1:0] hit_vec;
  logic [ SLC_WAYS-1:0] grp_shut;
  logic [ SLC_WAYS-1:0] own_part;
  logic [ SLC_WAYS-1:0] cand;
  logic [SLC_TAG_W-1:0] tag;

  assign tag = shn_slc_tag(line_i);

  always_comb begin
    hit_way_o = '0;
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      hit_vec[w]  = row_i[w].valid && (row_i[w].tag == tag);
      grp_shut[w] = grp_closed_i[w/WAYS_PER_GRP] || grp_off_i[w/WAYS_PER_GRP];
      own_part[w] = row_i[w].valid && (row_i[w].part_id == part_id_i);
      if (hit_vec[w]) begin
        hit_way_o = WAY_W'(w);
      end
    end
  end

  assign hit_o = (hit_vec != '0);

  // Candidates: partition mask, open groups, unlocked, own lines once at the capacity limit
  assign cand  = part_i.way_mask & ~grp_shut & ~slc_lock_i & (part_i.at_limit ? own_part : '1);

  // Line of every way, from registers, so that no hash is left behind the victim choice
  logic [SLC_WAYS-1:0][LINE_W-1:0] way_line;

  always_comb begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      way_line[w] = shn_slc_line(slc_set_i, row_i[w].tag);
    end
  end

  logic [ WAY_W-1:0] vic_way;
  logic [LINE_W-1:0] vic_line;

  shn_rrip_victim u_victim (
      .row_i  (row_i),
      .cand_i (cand),
      .line_i (way_line),
      .found_o(vic_found_o),
      .way_o  (vic_way),
      .line_o (vic_line),
      .rrip_o (rrip_o)
  );

  // Flush choice. A locked way of the group, or any way left valid, makes the pass report the set
  // not whole.
  logic [SLC_WAYS-1:0] flush_ways;
  logic [SLC_WAYS-1:0] flush_clean;
  logic [SLC_WAYS-1:0] flush_dirty;
  logic [SLC_WAYS-1:0] flush_left;
  logic [   WAY_W-1:0] dirty_way;
  logic                clean_any;
  logic                dirty_any;

  always_comb begin
    clean_way_o = '0;
    dirty_way   = '0;
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      flush_ways[w]  = (w / WAYS_PER_GRP) == int'(grp_i);
      flush_clean[w] = flush_ways[w] && row_i[w].valid && !row_i[w].dirty && !slc_lock_i[w];
      flush_dirty[w] = flush_ways[w] && row_i[w].valid && row_i[w].dirty && !slc_lock_i[w];
    end
    for (int w = SLC_WAYS - 1; w >= 0; w--) begin
      if (flush_clean[w]) begin
        clean_way_o = WAY_W'(w);
      end
      if (flush_dirty[w]) begin
        dirty_way = WAY_W'(w);
      end
    end
    clean_any = (flush_clean != '0);
    dirty_any = (flush_dirty != '0);
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      flush_left[w] = flush_ways[w] && (row_i[w].valid || slc_lock_i[w])
                    && !(clean_any && (WAY_W'(w) == clean_way_o));
    end
  end

  assign clean_any_o = clean_any && flush_i;
  assign dirty_any_o = dirty_any && flush_i;
  assign whole_o     = (flush_left == '0);

  // Line of the lowest dirty way, way 0 when there is none
  logic [SLC_WAYS-1:0] dirty_below;
  logic [SLC_WAYS-1:0] dirty_first;
  logic [  LINE_W-1:0] dirty_line;

  always_comb begin
    dirty_below = flush_dirty << 1;
    for (int unsigned shift = 1; shift < SLC_WAYS; shift *= 2) begin
      dirty_below = dirty_below | (dirty_below << shift);
    end
    dirty_first = flush_dirty & ~dirty_below;
    dirty_first[0] = dirty_first[0] || !dirty_any;
    dirty_line = '0;
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      dirty_line = dirty_line | (dirty_first[w] ? way_line[w] : '0);
    end
  end

  // The way whose line goes on to P3
  assign vic_way_o  = flush_i ? dirty_way : vic_way;
  assign vic_line_o = flush_i ? dirty_line : vic_line;

endmodule
