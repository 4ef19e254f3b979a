// Memory REQ out: one credit counter per memory node, on the free-running clock
//
// The memory interface spends a credit when it picks a request and sends the flit from its own
// register two cycles later, so the counters here take the pick (take_i) and only the flit's
// valid passes through. Availability is registered so that the pick starts from flops, and flit-pending is
// registered so that pend_i ends here and does not run on to a port.
module shn_mem_req_tx
  import shn_pkg::*;
#(
    parameter int unsigned CRD_MAX = 15,
    parameter int unsigned CRD_FULL = 8,
    localparam int unsigned CRD_W = $clog2(CRD_MAX + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic          [N_MEM-1:0] take_i,
    input  logic                      pend_i,
    input  logic                      in_valid_i,
    output logic          [N_MEM-1:0] crd_avail_o,
    output logic                      idle_o,
    output logic                      txact_o,
    input  logic                      lnkup_i,
    input  logic          [N_MEM-1:0] lcrdv_i,
    output logic                      flitpend_o,
    output logic                      flitv_o
);

  `include "shn_assert.svh"

  logic [N_MEM-1:0][CRD_W-1:0] crd_q;
  logic [N_MEM-1:0]            take_q;
  logic [N_MEM-1:0]            avail_q;
  logic [N_MEM-1:0]            left_one;
  logic [N_MEM-1:0]            left_two;
  logic                        flitpend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txact_o <= 1'b0;
    end else begin
      txact_o <= 1'b1;
    end
  end

  // Credit counters. A take is registered and subtracted a cycle later, so the loop from one
  // pick to the next ends at take_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q  <= '0;
      take_q <= '0;
    end else if (!lnkup_i) begin
      crd_q  <= '0;
      take_q <= '0;
    end else begin
      take_q <= take_i;
      for (int unsigned n = 0; n < N_MEM; n++) begin
        crd_q[n] <= crd_q[n] + CRD_W'(lcrdv_i[n]) - CRD_W'(take_q[n]);
      end
    end
  end

  // Availability for the next cycle: a credit left once the take in flight, the credit
  // returned now and this cycle's take are counted. The take comes late from the pick, so it
  // enters only at the last gate before the flop, and both counts are ready before it.
  always_comb begin
    for (int unsigned n = 0; n < N_MEM; n++) begin
      left_one[n] = (crd_q[n] > CRD_W'(take_q[n])) || lcrdv_i[n];
      left_two[n] = (crd_q[n] > CRD_W'(take_q[n]) + CRD_W'(1))
                  || (lcrdv_i[n] && (crd_q[n] > CRD_W'(take_q[n])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else if (!lnkup_i) begin
      avail_q <= '0;
    end else begin
      avail_q <= left_two | (left_one & ~take_i);
    end
  end

  assign crd_avail_o = avail_q;

  // A request picked just before link-up fell is dropped here, like any flit in flight then.
  // It is also dropped when link-up is back by the time it arrives, because its credit went
  // with the old link and the receiver counts from a new set.
  logic [1:0] down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '1;
    end else begin
      down_q <= {down_q[0], !lnkup_i};
    end
  end

  assign flitv_o = in_valid_i && lnkup_i && (down_q == '0);

  // Idle from registers only. A request that starts to wait shows here a cycle late, through
  // flitpend_q, and until then its own unit reports it busy.
  always_comb begin
    idle_o = !in_valid_i && !flitpend_q && (take_q == '0);
    for (int unsigned n = 0; n < N_MEM; n++) begin
      idle_o = idle_o && (crd_q[n] == CRD_W'(CRD_FULL));
    end
  end

  // Flit-pending a cycle after pend_i. A flit leaves two cycles after its pick, and pend_i is
  // high from the cycle its request starts to wait until the cycle after the pick, so the
  // output is high the cycle before every flit and beside it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flitpend_q <= 1'b0;
    end else begin
      flitpend_q <= pend_i;
    end
  end

  assign flitpend_o = flitpend_q;

  `SHN_ASSERT_NEVER(a_mem_take_no_credit, (take_i & ~crd_avail_o) != '0, clk_i, rst_ni)
  `SHN_ASSERT(a_mem_take_onehot, $onehot0(take_i), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_take_not_pending, (take_i != '0) && !pend_i, clk_i, rst_ni)
  `SHN_ASSERT(a_mem_picked_pending, (take_i != '0) |=> pend_i, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_flit_not_pending, in_valid_i && !flitpend_q, clk_i, rst_ni)
  for (genvar n = 0; n < N_MEM; n++) begin : g_crd
    `SHN_ASSERT_NEVER(a_mem_credit_overflow, crd_q[n] > CRD_W'(CRD_FULL), clk_i, rst_ni)
    `SHN_ASSERT_NEVER(a_mem_avail_no_credit, avail_q[n] && (crd_q[n] <= CRD_W'(take_q[n])), clk_i,
                      rst_ni)
    `SHN_ASSERT_NEVER(a_mem_avail_held_back, !avail_q[n] && (crd_q[n] > CRD_W'(take_q[n])), clk_i,
                      rst_ni)
  end

endmodule
