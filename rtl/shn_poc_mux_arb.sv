// Round-robin command port arbiter that also selects the winner's payload, in two levels
//
// It grants exactly as shn_poc_arb does without the age order, and holds its winner while the
// command waits for ready. The requesters are split into groups of GROUP. Each group picks its
// own round-robin winner and payload while the groups are arbitrated, so the payload passes two
// narrow selects after the pick instead of one wide select behind a pick across all N.
module shn_poc_mux_arb #(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP = 8,
    parameter type T = logic,
    localparam int unsigned N_GROUP = N / GROUP
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  T     [N-1:0] data_i,
    input  logic         ready_i,
    output logic         valid_o,
    output logic [N-1:0] gnt_o,
    output T             data_o
);

  `include "shn_assert.svh"

  // Lowest set bit, from a prefix OR that is log2 gates deep
  function automatic logic [GROUP-1:0] first_in_group(logic [GROUP-1:0] bits);
    logic [GROUP-1:0] reached;
    reached = bits;
    for (int unsigned shift = 1; shift < GROUP; shift *= 2) begin
      reached = reached | (reached << shift);
    end
    return bits & ~(reached << 1);
  endfunction

  function automatic logic [N_GROUP-1:0] first_group(logic [N_GROUP-1:0] bits);
    logic [N_GROUP-1:0] reached;
    reached = bits;
    for (int unsigned shift = 1; shift < N_GROUP; shift *= 2) begin
      reached = reached | (reached << shift);
    end
    return bits & ~(reached << 1);
  endfunction

  // Bits above the lowest set bit
  function automatic logic [GROUP-1:0] above_in_group(logic [GROUP-1:0] bits);
    logic [GROUP-1:0] reached;
    reached = bits;
    for (int unsigned shift = 1; shift < GROUP; shift *= 2) begin
      reached = reached | (reached << shift);
    end
    return reached << 1;
  endfunction

  function automatic logic [N_GROUP-1:0] groups_above(logic [N_GROUP-1:0] bits);
    logic [N_GROUP-1:0] reached;
    reached = bits;
    for (int unsigned shift = 1; shift < N_GROUP; shift *= 2) begin
      reached = reached | (reached << shift);
    end
    return reached << 1;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic         hold_q;
  logic [N-1:0] hold_gnt_q;

  assign masked_req = req_i & mask_q;

  // Winner inside each group. A group with requesters at or above the pointer picks the first
  // of those, else its first requester. This matches the flat round robin, because the group
  // picked below has masked requesters whenever any group has.
  logic [N_GROUP-1:0][GROUP-1:0] local_pick;
  logic [N_GROUP-1:0]            group_masked;
  logic [N_GROUP-1:0]            group_any;

  for (genvar g = 0; g < N_GROUP; g++) begin : g_local
    logic [GROUP-1:0] masked;
    logic [GROUP-1:0] requests;

    assign masked = masked_req[g*GROUP+:GROUP];
    assign requests = req_i[g*GROUP+:GROUP];
    assign group_masked[g] = (masked != '0);
    assign group_any[g] = (requests != '0);
    assign local_pick[g] = first_in_group(group_masked[g] ? masked : requests);
  end

  // Winning group
  logic [N_GROUP-1:0] group_pick;

  assign group_pick = first_group((group_masked != '0) ? group_masked : group_any);

  // A held winner replaces both selects
  logic [N_GROUP-1:0][GROUP-1:0] local_sel;
  logic [N_GROUP-1:0]            group_sel;
  logic [N_GROUP-1:0]            above_pick;
  logic [      N-1:0]            mask_next;

  assign above_pick = groups_above(group_pick);

  for (genvar g = 0; g < N_GROUP; g++) begin : g_sel
    assign local_sel[g] = hold_q ? hold_gnt_q[g*GROUP+:GROUP] : local_pick[g];
    assign group_sel[g] = hold_q ? (hold_gnt_q[g*GROUP+:GROUP] != '0) : group_pick[g];
    assign gnt_o[g*GROUP+:GROUP] = group_sel[g] ? local_sel[g] : '0;

    // Pointer past the round-robin pick: every group above its group, and the bits above it in
    // its own group
    assign mask_next[g*GROUP+:GROUP] = above_pick[g] ? '1
        : (group_pick[g] ? above_in_group(local_pick[g]) : '0);
  end

  assign valid_o = hold_q || (group_any != '0);

  // Payload
  T [N_GROUP-1:0] group_data;

  always_comb begin
    data_o = '0;
    for (int unsigned g = 0; g < N_GROUP; g++) begin
      group_data[g] = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        group_data[g] |= local_sel[g][i] ? data_i[g*GROUP+i] : '0;
      end
      data_o |= group_sel[g] ? group_data[g] : '0;
    end
  end

  // The pointer moves past the round-robin pick, also when a held winner goes out in its place
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q     <= '1;
      hold_q     <= 1'b0;
      hold_gnt_q <= '0;
    end else begin
      if (ready_i && (group_any != '0)) begin
        mask_q <= mask_next;
      end
      hold_q     <= valid_o && !ready_i;
      hold_gnt_q <= gnt_o;
    end
  end

  // Against the flat round robin
  function automatic logic [N-1:0] at_or_above(logic [N-1:0] bits);
    logic [N-1:0] reached;
    reached = bits;
    for (int unsigned shift = 1; shift < N; shift *= 2) begin
      reached = reached | (reached << shift);
    end
    return reached;
  endfunction

  logic [N-1:0] flat_from;
  logic [N-1:0] flat_pick;

  assign flat_from = (masked_req != '0) ? masked_req : req_i;
  assign flat_pick = flat_from & ~(at_or_above(flat_from) << 1);

  `SHN_ASSERT(a_arb_flat_pick, !hold_q |-> gnt_o == flat_pick, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_flat_mask, mask_next == (at_or_above(flat_pick) << 1), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_valid, valid_o == (gnt_o != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_held_req, hold_q |-> (hold_gnt_q & req_i) != '0, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_req, (gnt_o & ~req_i) == '0, clk_i, rst_ni)

endmodule
