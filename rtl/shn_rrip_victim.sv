// RRIP victim choice over one SLC set
//
// An invalid candidate way is taken first. Otherwise every candidate is aged until the oldest
// reaches 3, and the lowest-numbered candidate at 3 is the victim. The aged values are returned so
// the pass can write them back with the fill.
module shn_rrip_victim
  import shn_pkg::*;
(
    input  shn_tag_row_t                     row_i,
    input  logic         [SLC_WAYS-1:0]      cand_i,
    output logic                             found_o,
    output logic         [   WAY_W-1:0]      way_o,
    output logic         [SLC_WAYS-1:0][1:0] rrip_o
);

  logic [SLC_WAYS-1:0]               free_vec;
  logic [         3:0][SLC_WAYS-1:0] level_vec;
  logic [         1:0]               top;
  logic [SLC_WAYS-1:0]               pick_vec;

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

  assign pick_vec = (free_vec != '0) ? free_vec : level_vec[top];
  assign found_o  = (cand_i != '0);

  always_comb begin
    way_o = '0;
    for (int w = SLC_WAYS - 1; w >= 0; w--) begin
      if (pick_vec[w]) begin
        way_o = WAY_W'(w);
      end
    end
  end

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
