// Memory REQ out: one credit counter per memory node, on the free-running clock
module shn_mem_req_tx
  import shn_pkg::*;
#(
    parameter int unsigned CRD_MAX = 15,
    parameter int unsigned CRD_FULL = 8,
    localparam int unsigned CRD_W = $clog2(CRD_MAX + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      in_valid_i,
    input  shn_req_flit_t             in_flit_i,
    output logic                      in_ready_o,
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
  logic [MEM_W-1:0]            node;
  logic                        send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txact_o <= 1'b0;
    end else begin
      txact_o <= 1'b1;
    end
  end

  assign node = in_flit_i.tgt_id[MEM_W-1:0];
  assign in_ready_o = lnkup_i && (crd_q[node] != '0);
  assign send = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= '0;
    end else if (!lnkup_i) begin
      crd_q <= '0;
    end else begin
      for (int unsigned n = 0; n < N_MEM; n++) begin
        crd_q[n] <= crd_q[n] + CRD_W'(lcrdv_i[n]) - CRD_W'(send && (node == MEM_W'(n)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flitv_o <= 1'b0;
    end else begin
      flitv_o <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      flit_o <= in_flit_i;
    end
  end

  always_comb begin
    crd_avail_o = '0;
    idle_o = !flitv_o;
    for (int unsigned n = 0; n < N_MEM; n++) begin
      crd_avail_o[n] = lnkup_i && (crd_q[n] != '0);
      idle_o = idle_o && (crd_q[n] == CRD_W'(CRD_FULL));
    end
  end

  assign flitpend_o = in_valid_i || flitv_o;

  `SHN_ASSERT_NEVER(a_mem_tgt_range, in_valid_i && (in_flit_i.tgt_id >= NID_W'(N_MEM)), clk_i,
                    rst_ni)

endmodule
