// Inbound channel: receive buffer, link-up and credit return
//
// The buffer returns one credit per free entry. While the link is down (reset,
// or before enable_i rises after array initialization) no credit leaves and any
// flit is dropped and flagged, because the sender must hold its flits then.
// After the partner resets (partner_down_i) the link goes down and comes up
// again with a full set of credits once the buffer has drained.
module shn_link_rx #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    input  logic partner_down_i,
    // Link side
    output logic lnkup_o,
    input  logic flitpend_i,
    input  logic flitv_i,
    input  T     flit_i,
    output logic lcrdv_o,
    // Node side
    output logic out_valid_o,
    output T     out_flit_o,
    input  logic out_ready_i,
    output logic empty_o,
    output logic pending_o,
    output logic err_overflow_o
);

  `include "shn_assert.svh"

  logic             up_q;
  logic [CNT_W-1:0] owed_q;
  logic [CNT_W-1:0] owed_d;
  logic             push_ready;
  logic [CNT_W-1:0] count;
  logic             pop;
  logic             give;

  assign pop  = out_valid_o && out_ready_i;

  // Credits owed to the sender: the full depth after link-up, then one per freed entry
  assign give = up_q && (owed_q != '0);
  always_comb begin
    owed_d = owed_q;
    if (pop) begin
      owed_d = owed_d + 1'b1;
    end
    if (give) begin
      owed_d = owed_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q   <= 1'b0;
      owed_q <= '0;
    end else begin
      if (up_q && partner_down_i) begin
        up_q   <= 1'b0;
        owed_q <= '0;
      end else if (!up_q && enable_i && !partner_down_i && (count == '0)) begin
        up_q   <= 1'b1;
        owed_q <= CNT_W'(DEPTH);
      end else if (up_q) begin
        owed_q <= owed_d;
      end
    end
  end

  assign lnkup_o = up_q;
  assign lcrdv_o = give;
  assign pending_o = flitpend_i;
  assign empty_o = (count == '0);
  assign err_overflow_o = flitv_i && !(up_q && push_ready);

  shn_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(flitv_i && up_q),
      .push_data_i (flit_i),
      .push_ready_o(push_ready),
      .pop_valid_o (out_valid_o),
      .pop_data_o  (out_flit_o),
      .pop_ready_i (out_ready_i),
      .count_o     (count)
  );

  // A flit beyond the credits is an error the node records (err_overflow_o), so it is no assertion
  `SHN_ASSERT_NEVER(a_rx_down_owes, !up_q && (owed_q != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_rx_up_empty, !up_q ##1 up_q |-> $past(count == '0), clk_i, rst_ni)
  `SHN_ASSERT(a_rx_credit_bound, (32'(owed_q) + 32'(count)) <= DEPTH, clk_i, rst_ni)

endmodule
