// Memory request pick: one read slot or write-back queue entry a cycle, among those whose memory
// node has a credit. Requests of partitions under their bandwidth limit go first, then reads and
// writes take turns, and each class is round robin. The pick spends its node's credit in the same
// cycle and is registered for the flit build.
module shn_mem_pick
  import shn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [N_TRK-1:0]            rd_waiting_i,
    input  logic [N_TRK-1:0][MEM_W-1:0] rd_node_i,
    input  logic [N_TRK-1:0]            rd_over_i,
    input  logic [N_WBQ-1:0]            wr_waiting_i,
    input  logic [N_WBQ-1:0][MEM_W-1:0] wr_node_i,
    input  logic [N_WBQ-1:0]            wr_over_i,
    input  logic [N_MEM-1:0]            crd_avail_i,
    output logic [N_MEM-1:0]            crd_take_o,
    output logic                        send_o,
    output logic [N_TRK-1:0]            rd_sent_o,
    output logic [N_WBQ-1:0]            wr_sent_o,
    output logic                        pick_valid_o,
    output logic                        pick_write_o,
    output logic [TRK_W-1:0]            pick_trk_o,
    output logic [WBQ_W-1:0]            pick_wbq_o
);

  `include "shn_assert.svh"

  // Candidates
  logic [N_TRK-1:0] rd_under;
  logic [N_TRK-1:0] rd_over;
  logic [N_WBQ-1:0] wr_under;
  logic [N_WBQ-1:0] wr_over;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      rd_under[t] = rd_waiting_i[t] && crd_avail_i[rd_node_i[t]];
      rd_over[t]  = rd_under[t] && rd_over_i[t];
      rd_under[t] = rd_under[t] && !rd_over_i[t];
    end
    for (int unsigned e = 0; e < N_WBQ; e++) begin
      wr_under[e] = wr_waiting_i[e] && crd_avail_i[wr_node_i[e]];
      wr_over[e]  = wr_under[e] && wr_over_i[e];
      wr_under[e] = wr_under[e] && !wr_over_i[e];
    end
  end

  // Class choice
  logic rd_any_under;
  logic wr_any_under;
  logic rd_any;
  logic wr_any;
  logic pick_write;
  logic write_turn_q;
  logic send_read;
  logic send_write;

  assign rd_any_under = (rd_under != '0);
  assign wr_any_under = (wr_under != '0);
  assign rd_any = rd_any_under || (rd_over != '0);
  assign wr_any = wr_any_under || (wr_over != '0);

  // A class with in-limit requests goes before one without
  always_comb begin
    if (rd_any_under != wr_any_under) begin
      pick_write = wr_any_under;
    end else if (rd_any && wr_any) begin
      pick_write = write_turn_q;
    end else begin
      pick_write = wr_any;
    end
  end

  assign send_o = rd_any || wr_any;
  assign send_write = send_o && pick_write;
  assign send_read = send_o && !pick_write;

  // Arbiters. Each hands out its winner's node, decoded, beside its grant, so only the choice of
  // class follows the search.
  logic [N_TRK-1:0][N_MEM-1:0] rd_node_bit;
  logic [N_WBQ-1:0][N_MEM-1:0] wr_node_bit;
  logic [N_MEM-1:0]            take_read;
  logic [N_MEM-1:0]            take_write;
  logic [N_TRK-1:0]            rd_gnt;
  logic [N_WBQ-1:0]            wr_gnt;
  logic [TRK_W-1:0]            rd_idx;
  logic [WBQ_W-1:0]            wr_idx;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      rd_node_bit[t] = N_MEM'(1) << rd_node_i[t];
    end
    for (int unsigned e = 0; e < N_WBQ; e++) begin
      wr_node_bit[e] = N_MEM'(1) << wr_node_i[e];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shn_mem_rd_arb #(
      .N(N_TRK),
      .W(N_MEM)
  ) u_rd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_under),
      .yield_i    (rd_over),
      .data_i     (rd_node_bit),
      .advance_i  (send_read),
      .gnt_o      (rd_gnt),
      .gnt_idx_o  (rd_idx),
      .gnt_data_o (take_read),
      .gnt_valid_o()
  );

  shn_rr_arb_yield #(
      .N(N_WBQ),
      .W(N_MEM)
  ) u_wr_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wr_under),
      .yield_i    (wr_over),
      .data_i     (wr_node_bit),
      .advance_i  (send_write),
      .gnt_o      (wr_gnt),
      .gnt_idx_o  (wr_idx),
      .gnt_data_o (take_write),
      .gnt_valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign crd_take_o = !send_o ? '0 : pick_write ? take_write : take_read;
  assign rd_sent_o  = send_read ? rd_gnt : '0;
  assign wr_sent_o  = send_write ? wr_gnt : '0;

  // Pick register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
      pick_valid_o <= 1'b0;
      pick_write_o <= 1'b0;
      pick_trk_o   <= '0;
      pick_wbq_o   <= '0;
    end else begin
      pick_valid_o <= send_o;
      if (send_o) begin
        write_turn_q <= send_read;
        pick_write_o <= pick_write;
        pick_trk_o   <= rd_idx;
        pick_wbq_o   <= wr_idx;
      end
    end
  end

  // Credits: a pick spends a credit its node has
  `SHN_ASSERT(a_mem_pick_credit, send_o |-> $onehot(crd_take_o)
                                 && ((crd_take_o & ~crd_avail_i) == '0), clk_i, rst_ni)

  // A pick moves exactly one waiting request on, and one whose node it charges
  `SHN_ASSERT(a_mem_pick_one, send_o |-> $onehot({rd_sent_o, wr_sent_o}), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_pick_rd_waiting, (rd_sent_o & ~rd_waiting_i) != '0, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_pick_wr_waiting, (wr_sent_o & ~wr_waiting_i) != '0, clk_i, rst_ni)
  `SHN_ASSERT(a_mem_pick_rd_node, send_read |-> crd_take_o == rd_node_bit[rd_idx], clk_i, rst_ni)
  `SHN_ASSERT(a_mem_pick_wr_node, send_write |-> crd_take_o == wr_node_bit[wr_idx], clk_i, rst_ni)

  // Cases the tests must reach
  `SHN_COVER(c_mem_over_limit_waits, send_o && (rd_over != '0) && rd_any_under, clk_i, rst_ni)
  `SHN_COVER(c_mem_read_and_write_ready, rd_any && wr_any, clk_i, rst_ni)

endmodule
