// Memory write data: both beats of every sent write, in send order, after its request. The
// entries of sent writes queue here, and each beat is read from the line buffer only when the
// two-flit output queue has room for it on return, so a stalled channel never loses a beat.
module shn_mem_wdat
  import shn_pkg::*;
#(
    parameter logic [TXN_W-1:0] WRITE_TXN = TXN_W'(8'h40)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic          [NID_W-1:0]            node_id_i,
    input  logic                                 sent_valid_i,
    input  logic          [WBQ_W-1:0]            sent_idx_i,
    input  logic          [N_WBQ-1:0][ LB_W-1:0] wbq_lb_i,
    input  logic          [N_WBQ-1:0][QOS_W-1:0] wbq_qos_i,
    input  logic          [N_WBQ-1:0][MEM_W-1:0] wbq_node_i,
    input  logic          [N_WBQ-1:0]            wbq_ptl_i,
    output logic                                 lb_rd_valid_o,
    output shn_lb_rd_t                           lb_rd_o,
    input  logic                                 lb_rd_ready_i,
    input  shn_lb_data_t                         lb_rd_data_i,
    output logic                                 wdat_valid_o,
    output shn_dat_flit_t                        wdat_flit_o,
    input  logic                                 wdat_ready_i,
    output logic                                 data_done_valid_o,
    output logic          [WBQ_W-1:0]            data_done_idx_o,
    output logic                                 busy_o
);

  `include "shn_assert.svh"

  logic                      queue_ready;
  logic                      head_valid;
  logic          [WBQ_W-1:0] head;
  logic                      head_pop;
  logic                      beat_q;
  logic                      inflight_q;
  logic                      inflight_beat_q;
  logic          [WBQ_W-1:0] inflight_idx_q;
  logic                      lb_rd_take;
  logic                      out_push_ready;
  logic          [      1:0] out_count;
  shn_dat_flit_t             out_flit;

  // Sent entries
  /* verilator lint_off PINCONNECTEMPTY */
  shn_fifo #(
      .T    (logic [WBQ_W-1:0]),
      .DEPTH(N_WBQ)
  ) u_wd_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sent_valid_i),
      .push_data_i (sent_idx_i),
      .push_ready_o(queue_ready),
      .pop_valid_o (head_valid),
      .pop_data_o  (head),
      .pop_ready_i (head_pop),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Line buffer reads
  assign lb_rd_valid_o = head_valid && ((32'(out_count) + 32'(inflight_q)) < 2);
  assign lb_rd_o.lb = wbq_lb_i[head];
  assign lb_rd_o.beat = beat_q;
  assign lb_rd_take = lb_rd_valid_o && lb_rd_ready_i;
  assign head_pop = lb_rd_take && beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= lb_rd_take;
      if (lb_rd_take) begin
        beat_q <= !beat_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lb_rd_take) begin
      inflight_beat_q <= beat_q;
      inflight_idx_q  <= head;
    end
  end

  // A partial write sends the buffer's byte enables as they are, a full write every byte. A beat
  // that memory answered NDERR holds no data, so it is written as zero in poisoned words.
  always_comb begin
    out_flit = '0;
    out_flit.qos = wbq_qos_i[inflight_idx_q];
    out_flit.tgt_id = NID_W'(wbq_node_i[inflight_idx_q]);
    out_flit.src_id = node_id_i;
    out_flit.txn_id = WRITE_TXN | TXN_W'(inflight_idx_q);
    out_flit.opcode = DAT_NON_COPY_BACK_WR;
    out_flit.data_id = inflight_beat_q;
    out_flit.be = wbq_ptl_i[inflight_idx_q] ? lb_rd_data_i.be : '1;
    out_flit.data = lb_rd_data_i.data;
    out_flit.poison = lb_rd_data_i.poison;
    if (lb_rd_data_i.err == ERR_NDERR) begin
      out_flit.data = '0;
      out_flit.poison = '1;
    end
  end

  // Output queue
  shn_fifo #(
      .T    (shn_dat_flit_t),
      .DEPTH(2)
  ) u_wdat_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(inflight_q),
      .push_data_i (out_flit),
      .push_ready_o(out_push_ready),
      .pop_valid_o (wdat_valid_o),
      .pop_data_o  (wdat_flit_o),
      .pop_ready_i (wdat_ready_i),
      .count_o     (out_count)
  );

  assign data_done_valid_o = wdat_valid_o && wdat_ready_i && wdat_flit_o.data_id;
  assign data_done_idx_o = wdat_flit_o.txn_id[WBQ_W-1:0];
  assign busy_o = head_valid || inflight_q || wdat_valid_o;

  `SHN_ASSERT_HANDSHAKE(a_mem_wdat_stable, wdat_valid_o, wdat_ready_i, wdat_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_mem_lb_rd_stable, lb_rd_valid_o, lb_rd_ready_i, lb_rd_o, clk_i, rst_ni)

  // Write data never overruns its output queue
  `SHN_ASSERT_NEVER(a_mem_wdat_overrun, inflight_q && !out_push_ready, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_wd_queue_full, sent_valid_i && !queue_ready, clk_i, rst_ni)

  // Beat 1 follows beat 0 of its entry
  `SHN_ASSERT(a_mem_wdat_pairs, inflight_q && inflight_beat_q |-> inflight_idx_q == $past
                                (inflight_idx_q), clk_i, rst_ni)

endmodule
