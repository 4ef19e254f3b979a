// Memory REQ out: one credit counter per memory node, on the free-running clock
//
// The memory interface spends a credit when it picks a request and sends the flit from its own
// register two cycles later, so the counters here take the pick (take_i) and the flit passes
// through. crd_avail_o is a register kept beside the counters, which link-up low clears, so no
// port input reaches the pick.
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
    input  shn_req_flit_t             in_flit_i,
    output logic          [N_MEM-1:0] crd_avail_o,
    output logic                      idle_o,
    output logic                      txact_o,
    input  logic                      lnkup_i,
    input  logic          [N_MEM-1:0] lcrdv_i,
    output logic                      flitpend_o,
    output logic                      flitv_o,
    output shn_req_flit_t             flit_o
);

  `include "shn_assert.svh"

  logic [N_MEM-1:0][CRD_W-1:0] crd_q;
  logic [N_MEM-1:0]            avail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txact_o <= 1'b0;
    end else begin
      txact_o <= 1'b1;
    end
  end

  // Credit counters. The count with and without this cycle's take is formed first and the take
  // only selects, because it comes late from the pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q   <= '0;
      avail_q <= '0;
    end else begin
      for (int unsigned n = 0; n < N_MEM; n++) begin
        logic [CRD_W-1:0] keep;
        logic [CRD_W-1:0] spent;
        keep  = crd_q[n] + CRD_W'(lcrdv_i[n]);
        spent = keep - 1'b1;
        if (!lnkup_i) begin
          crd_q[n]   <= '0;
          avail_q[n] <= 1'b0;
        end else if (take_i[n]) begin
          crd_q[n]   <= spent;
          avail_q[n] <= (spent != '0);
        end else begin
          crd_q[n]   <= keep;
          avail_q[n] <= (keep != '0);
        end
      end
    end
  end

  // A request picked just before link-up fell is dropped here, like any flit in flight then,
  // because the node must send nothing while link-up is low
  assign flitv_o = in_valid_i && lnkup_i;
  assign flit_o  = in_flit_i;

  always_comb begin
    idle_o = !in_valid_i && !pend_i;
    for (int unsigned n = 0; n < N_MEM; n++) begin
      idle_o = idle_o && (crd_q[n] == CRD_W'(CRD_FULL));
    end
  end

  assign flitpend_o  = pend_i || in_valid_i;
  assign crd_avail_o = avail_q;

  `SHN_ASSERT_NEVER(a_mem_take_no_credit, (take_i & ~crd_avail_o) != '0, clk_i, rst_ni)
  for (genvar n = 0; n < N_MEM; n++) begin : g_avail
    `SHN_ASSERT(a_mem_avail_count, avail_q[n] == (crd_q[n] != '0), clk_i, rst_ni)
  end
  `SHN_ASSERT(a_mem_take_onehot, $onehot0(take_i), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_tgt_range, in_valid_i && (in_flit_i.tgt_id >= NID_W'(N_MEM)), clk_i,
                    rst_ni)
  for (genvar n = 0; n < N_MEM; n++) begin : g_crd
    `SHN_ASSERT_NEVER(a_mem_credit_overflow, crd_q[n] > CRD_W'(CRD_FULL), clk_i, rst_ni)
  end

endmodule
