// Credit conservation on the memory request channel: the sender, the pick pipeline and one
// receiver per memory node
module shn_credit_mem_fv
  import shn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             enable_i,
    input logic [N_MEM-1:0] want_i,
    input logic [N_MEM-1:0] free_i,
    input logic             wait_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned CRD_MAX = 7;
  localparam int unsigned NODE_W = $clog2(N_MEM);

  logic [N_MEM-1:0] avail;
  logic [N_MEM-1:0] take;
  logic [N_MEM-1:0] lcrdv;
  logic             pend;
  logic             idle;
  logic             txact;
  logic             lnkup_q;
  logic             flitpend;
  logic             flitv;

  // The memory interface's side: one pick a cycle among the wanted nodes that have a credit,
  // and the flit two cycles later
  logic              pick_valid_q;
  logic [NODE_W-1:0] pick_node_q;
  logic              req_valid_q;
  logic [NODE_W-1:0] req_node_q;
  logic [NODE_W-1:0] take_node;

  always_comb begin
    take = '0;
    take_node = '0;
    for (int n = N_MEM - 1; n >= 0; n--) begin
      if (want_i[n] && avail[n]) begin
        take = N_MEM'(1) << n;
        take_node = NODE_W'(n);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_node_q  <= '0;
      req_valid_q  <= 1'b0;
      req_node_q   <= '0;
    end else begin
      pick_valid_q <= (take != '0);
      pick_node_q  <= take_node;
      req_valid_q  <= pick_valid_q;
      req_node_q   <= pick_node_q;
    end
  end

  assign pend = wait_i || (take != '0) || pick_valid_q;

  shn_mem_req_tx #(
      .CRD_MAX (CRD_MAX),
      .CRD_FULL(DEPTH)
  ) u_tx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .take_i     (take),
      .pend_i     (pend),
      .in_valid_i (req_valid_q),
      .crd_avail_o(avail),
      .idle_o     (idle),
      .txact_o    (txact),
      .lnkup_i    (lnkup_q),
      .lcrdv_i    (lcrdv),
      .flitpend_o (flitpend),
      .flitv_o    (flitv)
  );

  // Receivers: link-up follows enable_i once the sender is active, a full set of credits after
  // it rises, one buffer entry a flit and a credit back for each entry freed
  logic [N_MEM-1:0][2:0] owed_q;
  logic [N_MEM-1:0][2:0] count_q;
  logic [N_MEM-1:0]      arrive;
  logic [N_MEM-1:0]      freed;
  logic                  lnkup_d;

  assign lnkup_d = enable_i && txact;

  always_comb begin
    for (int unsigned n = 0; n < N_MEM; n++) begin
      lcrdv[n]  = lnkup_q && (owed_q[n] != '0);
      arrive[n] = flitv && (req_node_q == NODE_W'(n));
      freed[n]  = free_i[n] && (count_q[n] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lnkup_q <= 1'b0;
      owed_q  <= '0;
      count_q <= '0;
    end else begin
      lnkup_q <= lnkup_d;
      for (int unsigned n = 0; n < N_MEM; n++) begin
        if (!lnkup_d) begin
          owed_q[n]  <= '0;
          count_q[n] <= '0;
        end else if (!lnkup_q) begin
          owed_q[n]  <= 3'(DEPTH);
          count_q[n] <= '0;
        end else begin
          owed_q[n]  <= owed_q[n] - 3'(lcrdv[n]) + 3'(freed[n]);
          count_q[n] <= count_q[n] + 3'(arrive[n]) - 3'(freed[n]);
        end
      end
    end
  end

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

  logic             past_valid_q;
  logic             lnkup_prev_q;
  logic             flitpend_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q    <= 1'b0;
      lnkup_prev_q    <= 1'b0;
      flitpend_prev_q <= 1'b0;
    end else begin
      past_valid_q    <= 1'b1;
      lnkup_prev_q    <= lnkup_q;
      flitpend_prev_q <= flitpend;
    end
  end

  // Credits held by the sender, a flit on the wire, buffered flits and credits owed by the
  // receiver add up to the depth on every node while the link is up
  logic [N_MEM-1:0][7:0] total;
  logic [N_MEM-1:0][7:0] held;

  always_comb begin
    for (int unsigned n = 0; n < N_MEM; n++) begin
      total[n] = 8'(u_tx.crd_q[n]) + 8'(arrive[n]) + 8'(count_q[n]) + 8'(owed_q[n]);
      held[n]  = 8'(u_tx.crd_q[n]) - 8'(u_tx.take_q[n]);
    end
  end

  for (genvar n = 0; n < N_MEM; n++) begin : g_node
    always_comb begin
      if (rst_ni && past_valid_q) begin
        if (lnkup_q) begin
          a_conserved : assert (total[n] == 8'(DEPTH));
        end
        if (!lnkup_q && !lnkup_prev_q) begin
          a_down_empty : assert ((u_tx.crd_q[n] == '0) && !avail[n]);
        end
        a_no_overflow : assert (!(arrive[n] && (count_q[n] == 3'(DEPTH))));
        a_avail_credit : assert (!avail[n] || (u_tx.crd_q[n] > 3'(u_tx.take_q[n])));
        a_avail_held : assert (avail[n] || (u_tx.crd_q[n] <= 3'(u_tx.take_q[n])));
      end
    end

    // Nothing is owed across a stop: an idle sender means empty receivers
    always_comb begin
      if (rst_ni && past_valid_q && lnkup_q && idle) begin
        a_idle_empty : assert ((count_q[n] == '0) && (owed_q[n] == '0));
      end
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      a_sent_up : assert (!flitv || lnkup_q);
      a_pend_beside : assert (!flitv || flitpend);
      a_pend_before : assert (!flitv || flitpend_prev_q);
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      c_full : cover (count_q[0] == 3'(DEPTH));
      c_last_credit : cover (lnkup_q && (held[1] == 8'd1) && (take == 8'b10));
      c_drop_with_credits : cover (lnkup_q && !lnkup_d && avail[0] && (held[0] >= 8'd2)
                                   && want_i[0]);
    end
  end

`ifndef FORMAL
  // The same properties as concurrent assertions, for the simulator
  for (genvar n = 0; n < N_MEM; n++) begin : g_sva
    a_sva_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && lnkup_q |-> total[n] == 8'(DEPTH));
    a_sva_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> !(arrive[n] && (count_q[n] == 3'(DEPTH))));
    a_sva_avail_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> avail[n] == (u_tx.crd_q[n] > 3'(u_tx.take_q[n])));
  end
  a_sva_pend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && flitv |-> flitpend && flitpend_prev_q);
`endif

endmodule
