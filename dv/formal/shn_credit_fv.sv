// Credit conservation on one link: the node's sender and a receive buffer. The sender resets
// only with the whole harness, so the receiver never sees a partner reset alone.
module shn_credit_fv
  import shn_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       enable_i,
    input logic       in_valid_i,
    input logic [7:0] in_data_i,
    input logic       out_ready_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned CRD_MAX = 7;

  logic       in_ready;
  logic       idle;
  logic       txact;
  logic       lnkup;
  logic       flitpend;
  logic       flitv;
  logic [7:0] flit;
  logic       lcrdv;
  logic       out_valid;
  logic [7:0] out_flit;
  logic       empty;
  logic       pending;
  logic       overflow;

  shn_link_tx #(
      .T       (logic [7:0]),
      .CRD_MAX (CRD_MAX),
      .CRD_FULL(DEPTH)
  ) u_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(in_valid_i),
      .in_flit_i (in_data_i),
      .in_ready_o(in_ready),
      .idle_o    (idle),
      .txact_o   (txact),
      .lnkup_i   (lnkup),
      .lcrdv_i   (lcrdv),
      .flitpend_o(flitpend),
      .flitv_o   (flitv),
      .flit_o    (flit)
  );

  shn_link_rx #(
      .T    (logic [7:0]),
      .DEPTH(DEPTH)
  ) u_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .partner_down_i(1'b0),
      .lnkup_o       (lnkup),
      .flitpend_i    (flitpend),
      .flitv_i       (flitv),
      .flit_i        (flit),
      .lcrdv_o       (lcrdv),
      .out_valid_o   (out_valid),
      .out_flit_o    (out_flit),
      .out_ready_i   (out_ready_i),
      .empty_o       (empty),
      .pending_o     (pending),
      .err_overflow_o(overflow)
  );

  // Credits held by the sender, flits on the wire, buffered flits and credits
  // owed by the receiver always add up to the buffer depth once the link is up
  logic [7:0] total;
  assign total = 8'(u_tx.crd_q) + 8'(flitv) + 8'(u_rx.count) + 8'(u_rx.owed_q);

  // The proof starts in reset; later resets may come at any time
`ifdef FORMAL
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
  end
`endif

  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      if (lnkup) begin
        a_conserved : assert (total == 8'(DEPTH));
      end else begin
        a_down_empty : assert (total == 8'(0));
      end
      a_no_overflow : assert (!overflow);
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      c_full : cover (u_rx.count == 3'(DEPTH));
    end
  end

  // Nothing is owed across a stop: an idle sender means an empty receiver
  always_comb begin
    if (rst_ni && past_valid_q && lnkup && idle) begin
      a_idle_empty : assert ((u_rx.count == '0) && (u_rx.owed_q == '0));
    end
  end

`ifndef FORMAL
  // The same properties as concurrent assertions, for the simulator
  a_sva_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && lnkup |-> total == 8'(DEPTH));
  a_sva_down_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !lnkup |-> total == 8'(0));
  a_sva_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> !overflow);
  a_sva_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && lnkup && idle |-> (u_rx.count == '0) && (u_rx.owed_q == '0));
`endif

endmodule
