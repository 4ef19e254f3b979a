// Command port arbiter: round robin, or oldest first from an age order, and the
// winner is kept while its command waits for ready so the payload stays stable
module shn_poc_arb #(
    parameter int unsigned N = 64,
    parameter bit AGE_ORDER = 1'b0,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    // Oldest requester, used when AGE_ORDER is set
    input  logic [N-1:0] oldest_i,
    input  logic         ready_i,
    output logic         valid_o,
    output logic [N-1:0] gnt_o
);

  `include "shn_assert.svh"

  logic             hold_q;
  logic [    N-1:0] hold_gnt_q;
  logic [    N-1:0] rr_gnt;
  logic [IDX_W-1:0] rr_idx;
  logic             rr_valid;
  logic [    N-1:0] pick;

  shn_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (valid_o && ready_i && !AGE_ORDER),
      .gnt_o      (rr_gnt),
      .gnt_idx_o  (rr_idx),
      .gnt_valid_o(rr_valid)
  );

  assign pick = AGE_ORDER ? oldest_i : rr_gnt;
  assign gnt_o = hold_q ? hold_gnt_q : pick;
  assign valid_o = (gnt_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_gnt_q <= '0;
    end else begin
      hold_q     <= valid_o && !ready_i;
      hold_gnt_q <= gnt_o;
    end
  end

  logic unused_rr;
  assign unused_rr = ^{rr_idx, rr_valid};

  `SHN_ASSERT(a_arb_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SHN_ASSERT(a_arb_held_req, hold_q |-> (hold_gnt_q & req_i) != '0, clk_i, rst_ni)
  `SHN_ASSERT(a_arb_gnt_req, (gnt_o & ~req_i) == '0, clk_i, rst_ni)

endmodule
