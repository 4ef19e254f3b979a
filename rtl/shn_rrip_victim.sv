// RRIP victim choice over one SLC set
//
// An invalid candidate way is taken first. Otherwise every candidate is aged until the oldest
// reaches 3, and the lowest-numbered candidate at 3 is the victim. The aged values are returned so
// the pass can write them back with the fill, and the victim's line so that it is ready for P3.
module shn_rrip_victim
  import shn_pkg::*;
(
    input  shn_tag_row_t                            row_i,
    input  logic         [SLC_WAYS-1:0]             cand_i,
    input  logic         [SLC_WAYS-1:0][LINE_W-1:0] line_i,
    output logic                                    found_o,
    output logic         [   WAY_W-1:0]             way_o,
    output logic         [  LINE_W-1:0]             line_o,
    output logic         [SLC_WAYS-1:0][       1:0] rrip_o
);

  logic [SLC_WAYS-1:0]               free_vec;
  logic [         3:0][SLC_WAYS-1:0] level_vec;
  logic [         1:0]               top;

  always_comb begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      free_vec[w] = cand_i[w] && !row_i[w].valid;
      for (int unsigned k = 0; k < 4; k++) begin
        level_vec[k][w] = cand_i[w] && row_i[w].valid && (row_i[w].rrip == 2'(k));
      end
    end
  end

  // Oldest level present among the candidates
  always_comb begin
    if (level_vec[3] != '0) begin
      top = 2'd3;
    end else if (level_vec[2] != '0) begin
      top = 2'd2;
    end else if (level_vec[1] != '0) begin
      top = 2'd1;
    end else begin
      top = 2'd0;
    end
  end

  assign found_o = (cand_i != '0);

  // The lowest way of the free ways and of each level is found, with its line, before the level
  // is known, so that the late choice of the level only steers the last multiplexer. With no
  // candidate at all the victim is way 0 of level 0.
  logic [4:0][SLC_WAYS-1:0] group_vec;
  logic [4:0][SLC_WAYS-1:0] first_vec;
  logic [4:0][   WAY_W-1:0] first_way;
  logic [4:0][  LINE_W-1:0] first_line;
  logic                     free_any;

  always_comb begin
    group_vec[3:0] = level_vec;
    group_vec[4] = free_vec;
    group_vec[0][0] = group_vec[0][0] || !found_o;
    for (int unsigned k = 0; k < 5; k++) begin
      logic [SLC_WAYS-1:0] below;
      below = group_vec[k] << 1;
      for (int unsigned shift = 1; shift < SLC_WAYS; shift *= 2) begin
        below = below | (below << shift);
      end
      first_vec[k]  = group_vec[k] & ~below;
      first_way[k]  = '0;
      first_line[k] = '0;
      for (int unsigned w = 0; w < SLC_WAYS; w++) begin
        first_way[k]  = first_way[k] | (first_vec[k][w] ? WAY_W'(w) : '0);
        first_line[k] = first_line[k] | (first_vec[k][w] ? line_i[w] : '0);
      end
    end
  end

  assign free_any = (free_vec != '0);
  assign way_o    = free_any ? first_way[4] : first_way[top];
  assign line_o   = free_any ? first_line[4] : first_line[top];

  // Aging applies only when a valid line is displaced
  always_comb begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      rrip_o[w] = row_i[w].rrip;
      if ((free_vec == '0) && cand_i[w] && row_i[w].valid) begin
        rrip_o[w] = row_i[w].rrip + (2'd3 - top);
      end
    end
  end

endmodule
