// Memory map: region match and interleaved node choice for one line address.
// The lowest-numbered valid region whose 4 KiB page range holds the line wins.
// Granule codes above 4 KiB are taken as 4 KiB.
module shn_mem_map
  import shn_pkg::*;
(
    input  shn_mem_region_t [N_MEM_REGION-1:0] map_i,
    input  logic            [      LINE_W-1:0] line_i,
    output logic                               mapped_o,
    output logic            [       MEM_W-1:0] node_o
);

  localparam int unsigned PAGE_LSB = 12 - LINE_OFS_W;
  localparam int unsigned MAX_GRANULE = 4;

  logic [PA_W-13:0] page;
  logic [N_MEM_REGION-1:0] hit;

  assign page = line_i[LINE_W-1:PAGE_LSB];

  always_comb begin
    for (int unsigned r = 0; r < N_MEM_REGION; r++) begin
      hit[r] = map_i[r].valid && (page >= map_i[r].base) && (page <= map_i[r].limit);
    end
  end

  // Winning region and its interleave
  logic [MEM_W-1:0] first_node;
  logic [1:0] count_log2;
  logic [2:0] granule;
  logic [MEM_W-1:0] select;
  logic [MEM_W-1:0] mask;

  always_comb begin
    first_node = '0;
    count_log2 = '0;
    granule = '0;
    for (int r = N_MEM_REGION - 1; r >= 0; r--) begin
      if (hit[r]) begin
        first_node = map_i[r].first_node;
        count_log2 = map_i[r].node_cnt_log2;
        granule = map_i[r].granule_log2;
      end
    end
  end

  // Node bits start at PA bit 8 + granule, that is line bit 2 + granule
  assign select = MEM_W'(line_i >> (2 + ((granule > 3'(MAX_GRANULE)) ? 3'(MAX_GRANULE) : granule)));
  assign mask = MEM_W'((1 << count_log2) - 1);

  assign mapped_o = (hit != '0);
  assign node_o = first_node + (select & mask);

endmodule
