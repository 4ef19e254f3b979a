// Memory map, second half: the lowest-numbered region that holds the line wins
module shn_mem_map_pick
  import shn_pkg::*;
(
    input  logic [N_MEM_REGION-1:0]            hit_i,
    input  logic [N_MEM_REGION-1:0][MEM_W-1:0] node_i,
    output logic                               mapped_o,
    output logic [       MEM_W-1:0]            node_o
);

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    node_o  = '0;
    for (int unsigned r = 0; r < N_MEM_REGION; r++) begin
      node_o |= (hit_i[r] && !earlier) ? node_i[r] : '0;
      earlier |= hit_i[r];
    end
  end

  assign mapped_o = (hit_i != '0);

endmodule
