// Issue register of one POC command port. The winner among the trackers (round robin, or
// the oldest requester given from outside) is registered together with its payload, and
// the unit sees only that register. The tracker is told when the unit takes the command, so
// the pick and the payload multiplexer reach neither the unit nor the trackers' next state.
module shn_poc_issue #(
    parameter int unsigned N = 64,
    parameter int unsigned W = 1,
    parameter bit AGE_ORDER = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [N-1:0]        req_i,
    // Oldest requester among req_i & ~held_o, used when AGE_ORDER is set
    input  logic [N-1:0]        oldest_i,
    input  logic [N-1:0][W-1:0] data_i,
    output logic [N-1:0]        held_o,
    output logic                valid_o,
    output logic [W-1:0]        data_o,
    input  logic                ready_i,
    output logic [N-1:0]        gnt_o
);

  `include "shn_assert.svh"

  logic                 valid_q;
  logic [        N-1:0] held_q;
  logic [        W-1:0] data_q;
  logic [        N-1:0] open_req;
  logic [        N-1:0] rr_gnt;
  logic [$clog2(N)-1:0] unused_rr_idx;
  logic                 unused_rr_valid;
  logic [        N-1:0] pick;
  logic [        W-1:0] pick_data;
  logic                 load;

  // The held tracker still asks until the unit takes its command
  assign open_req = req_i & ~held_q;
  assign load = !valid_q || ready_i;

  shn_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (open_req),
      .advance_i  (load && !AGE_ORDER),
      .gnt_o      (rr_gnt),
      .gnt_idx_o  (unused_rr_idx),
      .gnt_valid_o(unused_rr_valid)
  );

  assign pick = AGE_ORDER ? (oldest_i & open_req) : rr_gnt;

  always_comb begin
    pick_data = '0;
    for (int unsigned i = 0; i < N; i++) begin
      pick_data |= pick[i] ? data_i[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      held_q  <= '0;
      data_q  <= '0;
    end else if (load) begin
      valid_q <= (pick != '0);
      held_q  <= pick;
      data_q  <= pick_data;
    end
  end

  assign held_o  = held_q;
  assign valid_o = valid_q;
  assign data_o  = data_q;
  assign gnt_o   = ready_i ? held_q : '0;

  // Checks
  `SHN_ASSERT(a_issue_onehot, $onehot0(held_q), clk_i, rst_ni)
  `SHN_ASSERT(a_issue_valid, valid_q == (held_q != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_issue_pick_asked, (pick & ~open_req) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_issue_held_asks, (held_q & ~req_i) == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The registered payload must still be what its tracker asks for
  logic [W-1:0] held_data;

  always_comb begin
    held_data = '0;
    for (int unsigned i = 0; i < N; i++) begin
      held_data |= held_q[i] ? data_i[i] : '0;
    end
  end

  `SHN_ASSERT(a_issue_payload_current, valid_q |-> data_q == held_data, clk_i, rst_ni)
`endif

endmodule
