// Memory map: region match and interleaved node of one line address in every region.
// The caller takes the node of the lowest-numbered hit (shn_mem_map_pick), so the compares and
// the interleave can end in a register. Granule codes above 4 KiB are taken as 4 KiB.
module shn_mem_map
  import shn_pkg::*;
(
    input  shn_mem_region_t [N_MEM_REGION-1:0]            map_i,
    input  logic            [      LINE_W-1:0]            line_i,
    output logic            [N_MEM_REGION-1:0]            hit_o,
    output logic            [N_MEM_REGION-1:0][MEM_W-1:0] node_o
);

  localparam int unsigned PAGE_LSB = 12 - LINE_OFS_W;
  localparam int unsigned MAX_GRANULE = 4;

  logic [PA_W-13:0] page;

  assign page = line_i[LINE_W-1:PAGE_LSB];

  always_comb begin
    for (int unsigned r = 0; r < N_MEM_REGION; r++) begin
      logic [2:0] granule;
      logic [MEM_W-1:0] select;
      logic [MEM_W-1:0] mask;
      hit_o[r] = map_i[r].valid && (page >= map_i[r].base) && (page <= map_i[r].limit);
      // Node bits start at PA bit 8 + granule, that is line bit 2 + granule
      granule = (map_i[r].granule_log2 > 3'(MAX_GRANULE)) ? 3'(MAX_GRANULE) : map_i[r].granule_log2;
      select = MEM_W'(line_i >> (2 + granule));
      mask = MEM_W'((1 << map_i[r].node_cnt_log2) - 1);
      node_o[r] = map_i[r].first_node + (select & mask);
    end
  end

endmodule
