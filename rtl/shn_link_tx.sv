// Outbound channel: credit counter and flit register
//
// The counter sits on the free-running clock so a credit returned while the
// units are gated is never missed. The receiver grants exactly CRD_FULL
// credits after link-up, so a counter back at CRD_FULL means nothing is owed.
// With PEND_REG, flit-pending comes from a register and a flit is taken only
// once it is high, which costs the first flit after an idle cycle one cycle.
module shn_link_tx #(
    parameter type T = logic,
    parameter int unsigned CRD_MAX = 15,
    parameter int unsigned CRD_FULL = 8,
    parameter bit USE_CREDITS = 1'b1,
    // The memory write data has no credits and can spare the cycle
    parameter bit PEND_REG = !USE_CREDITS,
    localparam int unsigned CRD_W = $clog2(CRD_MAX + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Node side
    input  logic in_valid_i,
    input  T     in_flit_i,
    output logic in_ready_o,
    output logic idle_o,
    output logic owed_o,
    // Link side
    output logic txact_o,
    input  logic lnkup_i,
    input  logic lcrdv_i,
    output logic flitpend_o,
    output logic flitv_o,
    output T     flit_o
);

  `include "shn_assert.svh"

  logic [CRD_W-1:0] crd_q;
  logic             send;
  logic             pend_q;

  // A channel without credits is always accepted by its receiver while the link is up
  // Sender active: drops with the node's reset, so the receiver drops its link-up and issues a
  // full set of credits again once the node is back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txact_o <= 1'b0;
    end else begin
      txact_o <= 1'b1;
    end
  end

  assign in_ready_o = lnkup_i && (!USE_CREDITS || (crd_q != '0)) && (!PEND_REG || pend_q);
  assign send = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= '0;
    end else if (!lnkup_i) begin
      crd_q <= '0;
    end else begin
      crd_q <= crd_q + CRD_W'(lcrdv_i) - CRD_W'(send);
    end
  end

  // Flit out is registered. A flit already in the register when the receiver drops its link-up
  // is held off the port, because the receiver has reset and the flit's credit was of the old
  // link.
  logic flitv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flitv_q <= 1'b0;
    end else begin
      flitv_q <= send;
    end
  end

  assign flitv_o = flitv_q && lnkup_i;

  // Two copies of the flit register load the same value, and the kept port copy drives nothing
  // but the port, so the hold repair can pad the port path without delaying the enable feedback
  T            flit_q;
  T            flit_next;
  (* keep *) T flit_port_q;

  assign flit_next = send ? in_flit_i : flit_q;

  always_ff @(posedge clk_i) begin
    flit_q      <= flit_next;
    flit_port_q <= flit_next;
  end

  assign flit_o = flit_port_q;

  // Sent since link-up rose and not yet answered by the receiver's last credit. A credit that
  // arrives in this cycle is not counted yet.
  logic owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (!lnkup_i) begin
      owed_q <= 1'b0;
    end else if (send) begin
      owed_q <= 1'b1;
    end else if (crd_q == CRD_W'(CRD_FULL)) begin
      owed_q <= 1'b0;
    end
  end

  assign owed_o = USE_CREDITS && owed_q && (crd_q != CRD_W'(CRD_FULL));

  // Every credit the receiver issued is back, so nothing is owed across a stop
  assign idle_o = (!USE_CREDITS || (crd_q == CRD_W'(CRD_FULL))) && !flitv_q;

  // Registered flit-pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= in_valid_i;
    end
  end

  assign flitpend_o = (PEND_REG ? pend_q : in_valid_i) || flitv_q;

  `SHN_ASSERT_NEVER(a_tx_credit_overflow, USE_CREDITS && lnkup_i && (crd_q > CRD_W'(CRD_FULL)),
                    clk_i, rst_ni)

endmodule
