// Memory interface: maps each line to its memory node, sends reads and
// write-backs on the memory REQ channel, and returns read data to the line
// buffers. A read waits in its tracker's slot until its node has a credit, so
// one busy node never holds up the others. A DMT read is done once sent and a
// read to the node once both beats are in its line buffer. Write-backs leave
// from the write-back queue, their two beats read from the line buffer right
// after the request.
module shn_mem_if
  import shn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the memory map is used here, and only the header fields of a flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_cfg_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NID_W-1:0] node_id_i,
    input  logic                          cmd_valid_i,
    input  shn_mem_cmd_t                  cmd_i,
    output logic                          cmd_ready_o,
    output logic                          done_valid_o,
    output shn_mem_done_t                 done_o,
    input  logic           [  LINE_W-1:0] wbq_search_line_i,
    output logic                          wbq_search_hit_o,
    input  logic                          wbq_alloc_valid_i,
    input  shn_wbq_alloc_t                wbq_alloc_i,
    output logic           [   WBQ_W-1:0] wbq_alloc_idx_o,
    output logic                          wbq_full_o,
    output logic                          wbq_empty_o,
    output logic                          wbq_release_o,
    output logic           [N_WAYGRP-1:0] wbq_grp_pending_o,
    output logic                          req_valid_o,
    output shn_req_flit_t                 req_flit_o,
    input  logic                          req_ready_i,
    input  logic           [   N_MEM-1:0] crd_avail_i,
    output logic                          wdat_valid_o,
    output shn_dat_flit_t                 wdat_flit_o,
    input  logic                          wdat_ready_i,
    input  logic                          rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_rsp_flit_t                 rsp_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          rsp_ready_o,
    input  logic                          dat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_dat_flit_t                 dat_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          dat_ready_o,
    output logic                          lb_wr_valid_o,
    output shn_lb_wr_t                    lb_wr_o,
    input  logic                          lb_wr_ready_i,
    output logic                          lb_rd_valid_o,
    output shn_lb_rd_t                    lb_rd_o,
    input  logic                          lb_rd_ready_i,
    input  shn_lb_data_t                  lb_rd_data_i,
    output logic                          lb_free_valid_o,
    output logic           [    LB_W-1:0] lb_free_idx_o,
    output logic                          bw_evt_valid_o,
    output logic           [  PART_W-1:0] bw_evt_part_o,
    input  logic           [  N_PART-1:0] bw_over_i,
    output logic                          unmapped_valid_o,
    output shn_err_rec_t                  unmapped_rec_o,
    output logic                          mem_err_valid_o,
    output shn_err_rec_t                  mem_err_rec_o,
    output logic                          evt_read_o,
    output logic                          evt_write_o,
    output logic                          evt_dmt_o,
    output logic                          busy_o
);

  `include "shn_assert.svh"

  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [TXN_W-1:0] WRITE_TXN = TXN_W'(8'h40);

  // Error record info byte: [7:6] cause, [5:0] tracker or write-back queue index
  localparam logic [1:0] MERR_READ_DATA = 2'd0;
  localparam logic [1:0] MERR_WRITE_COMP = 2'd1;
  localparam logic [1:0] MERR_UNEXPECTED_RSP = 2'd2;
  localparam logic [1:0] MERR_UNEXPECTED_DAT = 2'd3;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SEND,
    RD_DATA,
    RD_DONE
  } rd_state_e;

  // Per-tracker read slot
  typedef struct packed {
    shn_mem_kind_e     kind;
    logic [LINE_W-1:0] line;
    logic [MEM_W-1:0]  node;
    logic [LB_W-1:0]   lb;
    logic [NID_W-1:0]  return_nid;
    logic [TXN_W-1:0]  return_txn_id;
    logic [QOS_W-1:0]  qos;
    logic [PART_W-1:0] part_id;
    logic              excl;
    shn_state_e        grant;
  } rd_slot_t;

  rd_state_e     [N_TRK-1:0]      rd_state_q;
  rd_slot_t                       rd_slot_q    [N_TRK];
  shn_resp_err_e                  rd_err_q     [N_TRK];
  logic          [N_TRK-1:0][1:0] rd_beats_q;

  // Address map for commands and allocations
  logic                           cmd_mapped;
  logic          [MEM_W-1:0]      cmd_node;
  logic                           alloc_mapped;
  logic          [MEM_W-1:0]      alloc_node;

  shn_mem_map u_cmd_map (
      .map_i   (cfg_i.mem_map),
      .line_i  (cmd_i.line),
      .mapped_o(cmd_mapped),
      .node_o  (cmd_node)
  );

  shn_mem_map u_alloc_map (
      .map_i   (cfg_i.mem_map),
      .line_i  (wbq_alloc_i.line),
      .mapped_o(alloc_mapped),
      .node_o  (alloc_node)
  );

  // Write-back queue
  logic                          wbq_write_ok;
  logic                          wbq_write_mapped;
  logic [LINE_W-1:0]             wbq_write_line;
  logic [ N_WBQ-1:0]             wbq_send_req;
  logic [ N_WBQ-1:0][ MEM_W-1:0] wbq_node;
  logic [ N_WBQ-1:0][PART_W-1:0] wbq_part;
  logic [ N_WBQ-1:0][ QOS_W-1:0] wbq_qos;
  logic [ N_WBQ-1:0][LINE_W-1:0] wbq_line;
  logic [ N_WBQ-1:0][  LB_W-1:0] wbq_lb;
  logic [ N_WBQ-1:0]             wbq_held;
  logic                          wbq_sent;
  logic [ WBQ_W-1:0]             wbq_sent_idx;
  logic                          wbq_data_done;
  logic [ WBQ_W-1:0]             wbq_data_done_idx;
  logic                          wbq_comp;
  logic [ WBQ_W-1:0]             wbq_comp_idx;
  logic                          wbq_comp_ok;
  logic                          cmd_take;
  logic                          cmd_write;

  assign cmd_write = (cmd_i.kind == MEM_WRITE);
  assign cmd_ready_o = (rd_state_q[cmd_i.trk] == RD_IDLE);
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  shn_wbq u_wbq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (wbq_alloc_valid_i),
      .alloc_i          (wbq_alloc_i),
      .alloc_mapped_i   (alloc_mapped),
      .alloc_node_i     (alloc_node),
      .alloc_idx_o      (wbq_alloc_idx_o),
      .full_o           (wbq_full_o),
      .empty_o          (wbq_empty_o),
      .search_line_i    (wbq_search_line_i),
      .search_hit_o     (wbq_search_hit_o),
      .write_valid_i    (cmd_take && cmd_write),
      .write_idx_i      (cmd_i.wbq_idx),
      .write_lb_i       (cmd_i.lb),
      .write_qos_i      (cmd_i.qos),
      .write_ok_o       (wbq_write_ok),
      .write_mapped_o   (wbq_write_mapped),
      .write_line_o     (wbq_write_line),
      .send_req_o       (wbq_send_req),
      .node_o           (wbq_node),
      .part_o           (wbq_part),
      .qos_o            (wbq_qos),
      .line_o           (wbq_line),
      .lb_o             (wbq_lb),
      .sent_valid_i     (wbq_sent),
      .sent_idx_i       (wbq_sent_idx),
      .data_done_valid_i(wbq_data_done),
      .data_done_idx_i  (wbq_data_done_idx),
      .comp_valid_i     (wbq_comp),
      .comp_idx_i       (wbq_comp_idx),
      .comp_ok_o        (wbq_comp_ok),
      .release_o        (wbq_release_o),
      .release_lb_o     (lb_free_idx_o),
      .held_o           (wbq_held)
  );

  assign lb_free_valid_o   = wbq_release_o;

  // The data of a held entry may still sit in any way group of the data array
  assign wbq_grp_pending_o = {N_WAYGRP{wbq_held != '0}};

  // Request candidates: a credit at the target node, and over-limit partitions last
  logic [N_TRK-1:0] rd_under;
  logic [N_TRK-1:0] rd_over;
  logic [N_WBQ-1:0] wr_under;
  logic [N_WBQ-1:0] wr_over;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      rd_under[t] = (rd_state_q[t] == RD_SEND) && crd_avail_i[rd_slot_q[t].node];
      rd_over[t]  = rd_under[t] && bw_over_i[rd_slot_q[t].part_id];
      rd_under[t] = rd_under[t] && !bw_over_i[rd_slot_q[t].part_id];
    end
    for (int unsigned e = 0; e < N_WBQ; e++) begin
      wr_under[e] = wbq_send_req[e] && crd_avail_i[wbq_node[e]];
      wr_over[e]  = wr_under[e] && bw_over_i[wbq_part[e]];
      wr_under[e] = wr_under[e] && !bw_over_i[wbq_part[e]];
    end
  end

  logic             rd_any_under;
  logic             wr_any_under;
  logic             rd_any;
  logic             wr_any;
  logic             pick_write;
  logic             write_turn_q;
  logic [N_TRK-1:0] rd_req;
  logic [N_WBQ-1:0] wr_req;
  logic [TRK_W-1:0] rd_idx;
  logic [WBQ_W-1:0] wr_idx;
  logic             send;
  logic             send_read;
  logic             send_write;

  assign rd_any_under = (rd_under != '0);
  assign wr_any_under = (wr_under != '0);
  assign rd_any = rd_any_under || (rd_over != '0);
  assign wr_any = wr_any_under || (wr_over != '0);
  assign rd_req = rd_any_under ? rd_under : rd_over;
  assign wr_req = wr_any_under ? wr_under : wr_over;

  // Reads and writes take turns, but a class with in-limit requests goes before one without
  always_comb begin
    if (rd_any_under != wr_any_under) begin
      pick_write = wr_any_under;
    end else if (rd_any && wr_any) begin
      pick_write = write_turn_q;
    end else begin
      pick_write = wr_any;
    end
  end

  assign send = rd_any || wr_any;
  assign send_write = send && pick_write && req_ready_i;
  assign send_read = send && !pick_write && req_ready_i;

  /* verilator lint_off PINCONNECTEMPTY */
  shn_rr_arb #(
      .N(N_TRK)
  ) u_rd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req),
      .advance_i  (send_read),
      .gnt_o      (),
      .gnt_idx_o  (rd_idx),
      .gnt_valid_o()
  );

  shn_rr_arb #(
      .N(N_WBQ)
  ) u_wr_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wr_req),
      .advance_i  (send_write),
      .gnt_o      (),
      .gnt_idx_o  (wr_idx),
      .gnt_valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
    end else if (send_read || send_write) begin
      write_turn_q <= send_read;
    end
  end

  // Request flit
  /* verilator lint_off UNUSEDSIGNAL */
  rd_slot_t rd_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_pick = rd_slot_q[rd_idx];

  always_comb begin
    req_flit_o = '0;
    req_flit_o.src_id = node_id_i;
    req_flit_o.size = SIZE_64B;
    if (pick_write) begin
      req_flit_o.qos = wbq_qos[wr_idx];
      req_flit_o.tgt_id = NID_W'(wbq_node[wr_idx]);
      req_flit_o.txn_id = WRITE_TXN | TXN_W'(wr_idx);
      req_flit_o.opcode = REQ_WRITE_NO_SNP_FULL;
      req_flit_o.addr = {wbq_line[wr_idx], LINE_OFS_W'(0)};
      req_flit_o.part_id = wbq_part[wr_idx];
    end else begin
      req_flit_o.qos = rd_pick.qos;
      req_flit_o.tgt_id = NID_W'(rd_pick.node);
      req_flit_o.txn_id = TXN_W'(rd_idx);
      req_flit_o.opcode = REQ_READ_NO_SNP;
      req_flit_o.addr = {rd_pick.line, LINE_OFS_W'(0)};
      req_flit_o.part_id = rd_pick.part_id;
      if (rd_pick.kind == MEM_READ_DMT) begin
        // The memory node grants the state its opcode names
        unique case (rd_pick.grant)
          ST_SC: req_flit_o.opcode = REQ_READ_CLEAN;
          ST_UC, ST_UD: req_flit_o.opcode = REQ_READ_UNIQUE;
          default: req_flit_o.opcode = REQ_READ_NO_SNP;
        endcase
        req_flit_o.excl = rd_pick.excl;
        req_flit_o.return_nid = rd_pick.return_nid;
        req_flit_o.return_txn_id = rd_pick.return_txn_id;
      end else begin
        req_flit_o.return_nid = node_id_i;
        req_flit_o.return_txn_id = TXN_W'(rd_idx);
      end
    end
  end

  assign req_valid_o = send;
  assign wbq_sent = send_write;
  assign wbq_sent_idx = wr_idx;

  assign bw_evt_valid_o = send_read || send_write;
  assign bw_evt_part_o = req_flit_o.part_id;
  assign evt_read_o = send_read;
  assign evt_dmt_o = send_read && (rd_pick.kind == MEM_READ_DMT);
  assign evt_write_o = send_write;

  // Write data: both beats of each sent write, in send order
  logic                      wd_push_ready;
  logic                      wd_head_valid;
  logic          [WBQ_W-1:0] wd_head;
  logic                      wd_pop;
  logic                      rd_beat_q;
  logic                      rd_inflight_q;
  logic                      rd_inflight_beat_q;
  logic          [WBQ_W-1:0] rd_inflight_idx_q;
  logic                      lb_rd_take;
  logic                      out_push;
  logic                      out_push_ready;
  logic          [      1:0] out_count;
  shn_dat_flit_t             out_flit;
  logic                      wdat_take;

  /* verilator lint_off PINCONNECTEMPTY */
  shn_fifo #(
      .T    (logic [WBQ_W-1:0]),
      .DEPTH(N_WBQ)
  ) u_wd_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(send_write),
      .push_data_i (wr_idx),
      .push_ready_o(wd_push_ready),
      .pop_valid_o (wd_head_valid),
      .pop_data_o  (wd_head),
      .pop_ready_i (wd_pop),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A beat is read only when the output queue has room for it on return
  assign lb_rd_valid_o = wd_head_valid && ((32'(out_count) + 32'(rd_inflight_q)) < 2);
  assign lb_rd_o.lb = wbq_lb[wd_head];
  assign lb_rd_o.beat = rd_beat_q;
  assign lb_rd_take = lb_rd_valid_o && lb_rd_ready_i;
  assign wd_pop = lb_rd_take && rd_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q <= 1'b0;
      rd_inflight_q <= 1'b0;
    end else begin
      rd_inflight_q <= lb_rd_take;
      if (lb_rd_take) begin
        rd_beat_q <= !rd_beat_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lb_rd_take) begin
      rd_inflight_beat_q <= rd_beat_q;
      rd_inflight_idx_q  <= wd_head;
    end
  end

  always_comb begin
    out_flit = '0;
    out_flit.qos = wbq_qos[rd_inflight_idx_q];
    out_flit.tgt_id = NID_W'(wbq_node[rd_inflight_idx_q]);
    out_flit.src_id = node_id_i;
    out_flit.txn_id = WRITE_TXN | TXN_W'(rd_inflight_idx_q);
    out_flit.opcode = DAT_NON_COPY_BACK_WR;
    out_flit.data_id = rd_inflight_beat_q;
    out_flit.be = lb_rd_data_i.be;
    out_flit.data = lb_rd_data_i.data;
    out_flit.poison = lb_rd_data_i.poison;
  end

  assign out_push = rd_inflight_q;

  shn_fifo #(
      .T    (shn_dat_flit_t),
      .DEPTH(2)
  ) u_wdat_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_data_i (out_flit),
      .push_ready_o(out_push_ready),
      .pop_valid_o (wdat_valid_o),
      .pop_data_o  (wdat_flit_o),
      .pop_ready_i (wdat_ready_i),
      .count_o     (out_count)
  );

  assign wdat_take = wdat_valid_o && wdat_ready_i;
  assign wbq_data_done = wdat_take && wdat_flit_o.data_id;
  assign wbq_data_done_idx = wdat_flit_o.txn_id[WBQ_W-1:0];

  // Read data from memory into the line buffer
  logic [TRK_W-1:0] dat_trk;
  logic             dat_expected;
  logic             dat_last;
  logic             dat_take;
  logic             dat_err_beat;
  logic             dat_read_err;
  logic             dat_unexpected;
  logic [      1:0] dat_beats;

  assign dat_trk = dat_flit_i.txn_id[TRK_W-1:0];
  assign dat_beats = rd_beats_q[dat_trk] | (2'b01 << dat_flit_i.data_id);
  assign dat_expected = (dat_flit_i.txn_id < TXN_W'(N_TRK)) && (dat_flit_i.opcode == DAT_COMP_DATA)
                      && (rd_state_q[dat_trk] == RD_DATA) && !rd_beats_q[dat_trk][dat_flit_i.data_id];
  assign dat_last = (dat_beats == 2'b11);
  assign dat_err_beat = dat_flit_i.resp_err inside {ERR_DERR, ERR_NDERR};

  assign lb_wr_valid_o = dat_valid_i && dat_expected;
  assign lb_wr_o.lb = rd_slot_q[dat_trk].lb;
  assign lb_wr_o.beat = dat_flit_i.data_id;
  assign lb_wr_o.merge = 1'b0;
  assign lb_wr_o.be = dat_flit_i.be;
  assign lb_wr_o.data = dat_flit_i.data;
  assign lb_wr_o.poison = dat_flit_i.poison;

  assign dat_ready_o = !dat_expected || lb_wr_ready_i;
  assign dat_take = dat_valid_i && dat_expected && lb_wr_ready_i;
  assign dat_read_err = dat_take && dat_last && (dat_err_beat || (rd_err_q[dat_trk] != ERR_OK));
  assign dat_unexpected = dat_valid_i && !dat_expected;

  // Responses from memory: write completions, and read receipts that need no action
  logic rsp_write;
  logic rsp_receipt;
  logic rsp_take;
  logic rsp_err_comp;
  logic rsp_unexpected;

  assign rsp_write = (rsp_flit_i.txn_id[TXN_W-1:WBQ_W] == WRITE_TXN[TXN_W-1:WBQ_W])
                   && (rsp_flit_i.opcode == RSP_COMP);
  assign rsp_receipt = (rsp_flit_i.txn_id < TXN_W'(N_TRK)) && (rsp_flit_i.opcode == RSP_READ_RECEIPT);
  assign wbq_comp_idx = rsp_flit_i.txn_id[WBQ_W-1:0];

  // A response waits a cycle when a data error takes the record port
  assign rsp_ready_o = !(dat_read_err || dat_unexpected);
  assign rsp_take = rsp_valid_i && rsp_ready_o;
  assign wbq_comp = rsp_take && rsp_write;
  assign rsp_err_comp = wbq_comp && wbq_comp_ok && (rsp_flit_i.resp_err != ERR_OK);
  assign rsp_unexpected = rsp_take && !rsp_receipt && !(rsp_write && wbq_comp_ok);

  // Error records, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_err_valid_o  <= 1'b0;
      unmapped_valid_o <= 1'b0;
    end else begin
      mem_err_valid_o <= dat_read_err || dat_unexpected || rsp_err_comp || rsp_unexpected;
      unmapped_valid_o <= cmd_take && (cmd_write ? (wbq_write_ok && !wbq_write_mapped) : !cmd_mapped);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_read_err) begin
      mem_err_rec_o.addr <= {rd_slot_q[dat_trk].line, LINE_OFS_W'(0)};
      mem_err_rec_o.info <= {MERR_READ_DATA, dat_trk};
    end else if (dat_unexpected) begin
      mem_err_rec_o.addr <= '0;
      mem_err_rec_o.info <= {MERR_UNEXPECTED_DAT, dat_flit_i.txn_id[5:0]};
    end else if (rsp_err_comp) begin
      mem_err_rec_o.addr <= {wbq_line[wbq_comp_idx], LINE_OFS_W'(0)};
      mem_err_rec_o.info <= {MERR_WRITE_COMP, 2'b00, wbq_comp_idx};
    end else begin
      mem_err_rec_o.addr <= '0;
      mem_err_rec_o.info <= {MERR_UNEXPECTED_RSP, rsp_flit_i.txn_id[5:0]};
    end
    unmapped_rec_o.addr <= {cmd_write ? wbq_write_line : cmd_i.line, LINE_OFS_W'(0)};
    unmapped_rec_o.info <= {2'b00, cmd_i.trk};
  end

  // Completions: one a cycle from the slots that are done
  logic [N_TRK-1:0] rd_done;
  logic [TRK_W-1:0] done_trk;

  always_comb begin
    done_trk = '0;
    for (int t = N_TRK - 1; t >= 0; t--) begin
      rd_done[t] = (rd_state_q[t] == RD_DONE);
      if (rd_done[t]) begin
        done_trk = TRK_W'(t);
      end
    end
  end

  assign done_valid_o = (rd_done != '0);
  assign done_o.trk   = done_trk;
  assign done_o.kind  = rd_slot_q[done_trk].kind;
  assign done_o.err   = rd_err_q[done_trk];

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= {N_TRK{RD_IDLE}};
      rd_beats_q <= '0;
      for (int unsigned t = 0; t < N_TRK; t++) begin
        rd_err_q[t] <= ERR_OK;
      end
    end else begin
      if (done_valid_o) begin
        rd_state_q[done_trk] <= RD_IDLE;
      end

      if (send_read) begin
        rd_state_q[rd_idx] <= (rd_pick.kind == MEM_READ_DMT) ? RD_DONE : RD_DATA;
      end

      if (dat_take) begin
        rd_beats_q[dat_trk] <= dat_beats;
        // NDERR for the whole access outranks DERR on a beat
        if ((dat_flit_i.resp_err == ERR_NDERR) || (rd_err_q[dat_trk] == ERR_NDERR)) begin
          rd_err_q[dat_trk] <= ERR_NDERR;
        end else if (dat_err_beat) begin
          rd_err_q[dat_trk] <= ERR_DERR;
        end
        if (dat_last) begin
          rd_state_q[dat_trk] <= RD_DONE;
        end
      end

      // Writes are done once the queue holds them, and unmapped reads at once
      if (cmd_take) begin
        rd_beats_q[cmd_i.trk] <= '0;
        if (cmd_write) begin
          rd_state_q[cmd_i.trk] <= RD_DONE;
          rd_err_q[cmd_i.trk]   <= (wbq_write_ok && !wbq_write_mapped) ? ERR_NDERR : ERR_OK;
        end else if (!cmd_mapped) begin
          rd_state_q[cmd_i.trk] <= RD_DONE;
          rd_err_q[cmd_i.trk]   <= ERR_NDERR;
        end else begin
          rd_state_q[cmd_i.trk] <= RD_SEND;
          rd_err_q[cmd_i.trk]   <= ERR_OK;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      rd_slot_q[cmd_i.trk].kind <= cmd_i.kind;
      rd_slot_q[cmd_i.trk].line <= cmd_i.line;
      rd_slot_q[cmd_i.trk].node <= cmd_node;
      rd_slot_q[cmd_i.trk].lb <= cmd_i.lb;
      rd_slot_q[cmd_i.trk].return_nid <= cmd_i.return_nid;
      rd_slot_q[cmd_i.trk].return_txn_id <= cmd_i.return_txn_id;
      rd_slot_q[cmd_i.trk].qos <= cmd_i.qos;
      rd_slot_q[cmd_i.trk].part_id <= cmd_i.part_id;
      rd_slot_q[cmd_i.trk].excl <= cmd_i.exclusive_ok;
      rd_slot_q[cmd_i.trk].grant <= cmd_i.grant.state;
    end
  end

  assign busy_o = (rd_state_q != {N_TRK{RD_IDLE}}) || !wbq_empty_o || wd_head_valid || rd_inflight_q
                || wdat_valid_o || mem_err_valid_o || unmapped_valid_o;

  // Handshakes
  `SHN_ASSERT_HANDSHAKE(a_mem_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_mem_req_stable, req_valid_o, req_ready_i, req_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_mem_wdat_stable, wdat_valid_o, wdat_ready_i, wdat_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_mem_lb_wr_stable, lb_wr_valid_o, lb_wr_ready_i, lb_wr_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_mem_lb_rd_stable, lb_rd_valid_o, lb_rd_ready_i, lb_rd_o, clk_i, rst_ni)
  `SHN_ASSERT_KNOWN(a_mem_valid_known, {req_valid_o, wdat_valid_o, done_valid_o, lb_free_valid_o},
                    clk_i, rst_ni)

  // Credits: a request goes only to a node with a credit, which the link then takes
  `SHN_ASSERT(a_mem_req_credit, req_valid_o |-> crd_avail_i[req_flit_o.tgt_id[MEM_W-1:0]], clk_i,
              rst_ni)
  `SHN_ASSERT(a_mem_req_ready, req_valid_o |-> req_ready_i, clk_i, rst_ni)

  // A tracker has one memory command at a time, and a write names a held entry
  `SHN_ASSERT_NEVER(a_mem_cmd_busy_trk,
                    cmd_valid_i && !cmd_ready_o && !(done_valid_o && (done_trk == cmd_i.trk)),
                    clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_write_not_held, cmd_valid_i && cmd_write && !wbq_write_ok, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_cmd_kind, cmd_valid_i && (cmd_i.kind == shn_mem_kind_e'(2'd3)), clk_i,
                    rst_ni)

  // Write data never overruns its output queue
  `SHN_ASSERT_NEVER(a_mem_wdat_overrun, out_push && !out_push_ready, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_wd_queue_full, send_write && !wd_push_ready, clk_i, rst_ni)

  // Cases the tests must reach
  `SHN_COVER(c_mem_over_limit_waits, send && (rd_over != '0) && rd_any_under, clk_i, rst_ni)
  `SHN_COVER(c_mem_no_credit_waits, (rd_state_q != {N_TRK{RD_IDLE}}) && !rd_any && !wr_any, clk_i,
             rst_ni)
  `SHN_COVER(c_mem_read_and_write_ready, rd_any && wr_any, clk_i, rst_ni)
  `SHN_COVER(c_mem_beat_one_first, dat_take && dat_flit_i.data_id && !rd_beats_q[dat_trk][0],
             clk_i, rst_ni)

endmodule
