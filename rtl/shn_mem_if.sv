// Memory interface: maps each line to its memory node, sends reads and write-backs on the
// memory REQ channel, and returns read data to the line buffers. A read waits in its tracker's
// slot until its node has a credit, so one busy node never holds up the others. The pick
// (shn_mem_pick) spends its credit at once, the flit is built from the picked slot or entry in
// the next cycle, and a write's two beats (shn_mem_wdat) follow from the line buffer.
module shn_mem_if
  import shn_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Only the memory map is used here, and only the header fields of a flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NID_W-1:0]            node_id_i,
    input  logic                                     cmd_valid_i,
    input  shn_mem_cmd_t                             cmd_i,
    output logic                                     cmd_ready_o,
    output logic                                     done_valid_o,
    output shn_mem_done_t                            done_o,
    input  logic           [  LINE_W-1:0]            wbq_search_line_i,
    output logic                                     wbq_search_hit_o,
    input  logic                                     wbq_alloc_valid_i,
    input  shn_wbq_alloc_t                           wbq_alloc_i,
    input  logic           [N_WAYGRP-1:0]            wbq_alloc_grp_i,
    output logic           [   WBQ_W-1:0]            wbq_alloc_idx_o,
    output logic                                     wbq_full_o,
    output logic                                     wbq_nearly_full_o,
    output logic                                     wbq_empty_o,
    output logic                                     wbq_release_o,
    output logic           [N_WAYGRP-1:0]            wbq_grp_pending_o,
    output logic                                     req_valid_o,
    output shn_req_flit_t                            req_flit_o,
    output logic                                     req_pend_o,
    input  logic           [   N_MEM-1:0]            crd_avail_i,
    output logic           [   N_MEM-1:0]            crd_take_o,
    output logic                                     wdat_valid_o,
    output shn_dat_flit_t                            wdat_flit_o,
    input  logic                                     wdat_ready_i,
    input  logic                                     rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_rsp_flit_t                            rsp_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     rsp_ready_o,
    input  logic                                     dat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_dat_flit_t                            dat_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     dat_ready_o,
    output logic                                     lb_wr_valid_o,
    output shn_lb_wr_t                               lb_wr_o,
    input  logic                                     lb_wr_ready_i,
    output logic                                     lb_rd_valid_o,
    output shn_lb_rd_t                               lb_rd_o,
    input  logic                                     lb_rd_ready_i,
    // A beat's read error means nothing to a write
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_lb_data_t                             lb_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     lb_free_valid_o,
    output logic           [    LB_W-1:0]            lb_free_idx_o,
    output logic                                     bw_evt_valid_o,
    output logic           [  PART_W-1:0]            bw_evt_part_o,
    input  logic           [  N_PART-1:0]            bw_over_i,
    output logic                                     unmapped_valid_o,
    output shn_err_rec_t                             unmapped_rec_o,
    output logic                                     mem_err_valid_o,
    output shn_err_rec_t                             mem_err_rec_o,
    output logic                                     evt_read_o,
    output logic                                     evt_write_o,
    output logic                                     evt_dmt_o,
    // Requests in flight, for the link watch
    output logic           [   N_TRK-1:0]            rd_waiting_o,
    output logic           [   N_TRK-1:0]            rd_open_o,
    output logic           [   N_TRK-1:0]            rd_dmt_o,
    output logic           [   N_TRK-1:0][MEM_W-1:0] rd_node_o,
    output logic           [   N_WBQ-1:0]            wr_open_o,
    output logic           [   N_WBQ-1:0][MEM_W-1:0] wr_node_o,
    output logic                                     busy_o
);

  `include "shn_assert.svh"

  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [TXN_W-1:0] WRITE_TXN = TXN_W'(8'h40);

  // Error record info byte: [7:6] cause, [5:0] tracker or write-back queue index
  localparam logic [1:0] MERR_READ_DATA = 2'd0;
  localparam logic [1:0] MERR_WRITE_COMP = 2'd1;
  localparam logic [1:0] MERR_UNEXPECTED_RSP = 2'd2;
  localparam logic [1:0] MERR_UNEXPECTED_DAT = 2'd3;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_SEND,
    RD_DATA,
    RD_WRITE,
    RD_DONE
  } rd_state_e;

  // Per-tracker slot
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

  // Commands are always taken. A command is registered, its line is mapped in the next cycle,
  // and its slot takes it in the cycle after that. A tracker sends its next command only after
  // the done of its last, and a done leaves from a slot that is already idle.
  logic                           cmd_valid_q;
  shn_mem_cmd_t                   cmd_q;
  logic                           cmd_is_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      cmd_q <= cmd_i;
    end
  end

  assign cmd_ready_o  = 1'b1;
  assign cmd_is_write = (cmd_q.kind == MEM_WRITE) || (cmd_q.kind == MEM_WRITE_PTL);

  // Address maps of a read's line and of a write's line in its queue entry, side by side so that
  // the entry's read does not lead into the compares of the read map. The hits and every
  // region's node are registered, and the winning region is taken in the next cycle.
  logic [       N_WBQ-1:0][LINE_W-1:0] wbq_line;
  logic [      LINE_W-1:0]             write_line;
  logic [N_MEM_REGION-1:0]             read_hit;
  logic [N_MEM_REGION-1:0][ MEM_W-1:0] read_node;
  logic [N_MEM_REGION-1:0]             write_hit;
  logic [N_MEM_REGION-1:0][ MEM_W-1:0] write_node;

  assign write_line = wbq_line[cmd_q.wbq_idx];

  shn_mem_map u_read_map (
      .map_i (cfg_i.mem_map),
      .line_i(cmd_q.line),
      .hit_o (read_hit),
      .node_o(read_node)
  );

  shn_mem_map u_write_map (
      .map_i (cfg_i.mem_map),
      .line_i(write_line),
      .hit_o (write_hit),
      .node_o(write_node)
  );

  // Mapped command
  logic                                       apply_valid_q;
  logic                                       cmd_take;
  logic                                       cmd_write;
  shn_mem_cmd_t                               apply_q;
  logic         [N_MEM_REGION-1:0]            apply_hit_q;
  logic         [N_MEM_REGION-1:0][MEM_W-1:0] apply_region_node_q;
  logic         [      LINE_W-1:0]            apply_line_q;
  logic                                       apply_own_q;
  logic                                       apply_mapped;
  logic         [       MEM_W-1:0]            apply_node;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_valid_q <= 1'b0;
    end else begin
      apply_valid_q <= cmd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_q) begin
      apply_q             <= cmd_q;
      apply_hit_q         <= cmd_is_write ? write_hit : read_hit;
      apply_region_node_q <= cmd_is_write ? write_node : read_node;
      apply_line_q        <= cmd_is_write ? write_line : cmd_q.line;
      apply_own_q         <= !cmd_is_write || (write_line == cmd_q.line);
    end
  end

  shn_mem_map_pick u_map_pick (
      .hit_i   (apply_hit_q),
      .node_i  (apply_region_node_q),
      .mapped_o(apply_mapped),
      .node_o  (apply_node)
  );

  assign cmd_take  = apply_valid_q;
  assign cmd_write = (apply_q.kind == MEM_WRITE) || (apply_q.kind == MEM_WRITE_PTL);

  // Write-back queue
  logic                                  wbq_write_ok;
  logic          [N_WBQ-1:0]             wbq_send_req;
  logic          [N_WBQ-1:0][ MEM_W-1:0] wbq_node;
  logic          [N_WBQ-1:0][PART_W-1:0] wbq_part;
  logic          [N_WBQ-1:0][ QOS_W-1:0] wbq_qos;
  logic          [N_WBQ-1:0][  LB_W-1:0] wbq_lb;
  logic          [N_WBQ-1:0]             wbq_ptl;
  logic          [N_WBQ-1:0]             wbq_sent;
  logic                                  wbq_data_done;
  logic          [WBQ_W-1:0]             wbq_data_done_idx;
  logic                                  wbq_comp;
  logic          [WBQ_W-1:0]             wbq_comp_idx;
  logic                                  wbq_comp_ok;
  logic                                  wbq_notify;
  logic          [TRK_W-1:0]             wbq_notify_trk;
  shn_resp_err_e                         wbq_notify_err;

  shn_wbq u_wbq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (wbq_alloc_valid_i),
      .alloc_i          (wbq_alloc_i),
      .alloc_grp_i      (wbq_alloc_grp_i),
      .alloc_idx_o      (wbq_alloc_idx_o),
      .full_o           (wbq_full_o),
      .nearly_full_o    (wbq_nearly_full_o),
      .empty_o          (wbq_empty_o),
      .search_line_i    (wbq_search_line_i),
      .search_hit_o     (wbq_search_hit_o),
      .write_valid_i    (cmd_take && cmd_write),
      .write_idx_i      (apply_q.wbq_idx),
      .write_lb_i       (apply_q.lb),
      .write_qos_i      (apply_q.qos),
      .write_ptl_i      (apply_q.kind == MEM_WRITE_PTL),
      .write_notify_i   (apply_q.wait_comp),
      .write_trk_i      (apply_q.trk),
      .write_mapped_i   (apply_mapped),
      .write_drop_i     (apply_q.drop),
      .write_node_i     (apply_node),
      .write_ok_o       (wbq_write_ok),
      .send_req_o       (wbq_send_req),
      .node_o           (wbq_node),
      .part_o           (wbq_part),
      .qos_o            (wbq_qos),
      .line_o           (wbq_line),
      .lb_o             (wbq_lb),
      .ptl_o            (wbq_ptl),
      .sent_i           (wbq_sent),
      .open_o           (wr_open_o),
      .data_done_valid_i(wbq_data_done),
      .data_done_idx_i  (wbq_data_done_idx),
      .comp_valid_i     (wbq_comp),
      .comp_idx_i       (wbq_comp_idx),
      .comp_err_i       (rsp_flit_i.resp_err),
      .comp_ok_o        (wbq_comp_ok),
      .release_o        (wbq_release_o),
      .release_lb_o     (lb_free_idx_o),
      .release_notify_o (wbq_notify),
      .release_trk_o    (wbq_notify_trk),
      .release_err_o    (wbq_notify_err),
      .grp_pending_o    (wbq_grp_pending_o)
  );

  assign lb_free_valid_o = wbq_release_o;

  // Bandwidth state per slot and entry, a cycle old. A late over-limit flag only changes which
  // request goes first, and it takes the 64-way partition lookup off the pick.
  logic [N_TRK-1:0] rd_over_q;
  logic [N_WBQ-1:0] wr_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_over_q <= '0;
      wr_over_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        rd_over_q[t] <= bw_over_i[rd_slot_q[t].part_id];
      end
      if (cmd_take) begin
        rd_over_q[apply_q.trk] <= bw_over_i[apply_q.part_id];
      end
      for (int unsigned e = 0; e < N_WBQ; e++) begin
        wr_over_q[e] <= bw_over_i[wbq_part[e]];
      end
    end
  end

  // Request pick
  logic                        send;
  logic [N_TRK-1:0]            rd_waiting;
  logic [N_TRK-1:0][MEM_W-1:0] rd_node;
  logic [N_TRK-1:0]            rd_sent;
  logic                        pick_valid_q;
  logic                        pick_write_q;
  logic [TRK_W-1:0]            pick_trk_q;
  logic [WBQ_W-1:0]            pick_wbq_q;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      rd_waiting[t] = (rd_state_q[t] == RD_SEND);
      rd_node[t] = rd_slot_q[t].node;
    end
  end

  // A read is open from its pick until its last beat has left the receive buffer
  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      rd_open_o[t] = (rd_state_q[t] == RD_DATA) && (rd_beats_q[t] != 2'b11);
      rd_dmt_o[t]  = (rd_slot_q[t].kind == MEM_READ_DMT);
    end
  end

  assign rd_waiting_o = rd_waiting;
  assign rd_node_o = rd_node;
  assign wr_node_o = wbq_node;

  shn_mem_pick u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_waiting_i(rd_waiting),
      .rd_node_i   (rd_node),
      .rd_over_i   (rd_over_q),
      .wr_waiting_i(wbq_send_req),
      .wr_node_i   (wbq_node),
      .wr_over_i   (wr_over_q),
      .crd_avail_i (crd_avail_i),
      .crd_take_o  (crd_take_o),
      .send_o      (send),
      .rd_sent_o   (rd_sent),
      .wr_sent_o   (wbq_sent),
      .pick_valid_o(pick_valid_q),
      .pick_write_o(pick_write_q),
      .pick_trk_o  (pick_trk_q),
      .pick_wbq_o  (pick_wbq_q)
  );

  // Request flit, from the picked slot or entry
  /* verilator lint_off UNUSEDSIGNAL */
  rd_slot_t      rd_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  shn_req_flit_t req_flit;

  assign rd_pick = rd_slot_q[pick_trk_q];

  always_comb begin
    req_flit = '0;
    req_flit.src_id = node_id_i;
    req_flit.size = SIZE_64B;
    if (pick_write_q) begin
      req_flit.qos = wbq_qos[pick_wbq_q];
      req_flit.tgt_id = NID_W'(wbq_node[pick_wbq_q]);
      req_flit.txn_id = WRITE_TXN | TXN_W'(pick_wbq_q);
      req_flit.opcode = wbq_ptl[pick_wbq_q] ? REQ_WRITE_NO_SNP_PTL : REQ_WRITE_NO_SNP_FULL;
      req_flit.addr = {wbq_line[pick_wbq_q], LINE_OFS_W'(0)};
      req_flit.part_id = wbq_part[pick_wbq_q];
    end else begin
      req_flit.qos = rd_pick.qos;
      req_flit.tgt_id = NID_W'(rd_pick.node);
      req_flit.txn_id = TXN_W'(pick_trk_q);
      req_flit.opcode = REQ_READ_NO_SNP;
      req_flit.addr = {rd_pick.line, LINE_OFS_W'(0)};
      req_flit.part_id = rd_pick.part_id;
      if (rd_pick.kind == MEM_READ_DMT) begin
        // The memory node grants the state its opcode names
        unique case (rd_pick.grant)
          ST_SC: req_flit.opcode = REQ_READ_CLEAN;
          ST_UC, ST_UD: req_flit.opcode = REQ_READ_UNIQUE;
          default: req_flit.opcode = REQ_READ_NO_SNP;
        endcase
        req_flit.excl = rd_pick.excl;
        req_flit.return_nid = rd_pick.return_nid;
        req_flit.return_txn_id = rd_pick.return_txn_id;
      end else begin
        req_flit.return_nid = node_id_i;
        req_flit.return_txn_id = TXN_W'(pick_trk_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
      evt_read_o  <= 1'b0;
      evt_write_o <= 1'b0;
      evt_dmt_o   <= 1'b0;
    end else begin
      req_valid_o <= pick_valid_q;
      evt_read_o  <= pick_valid_q && !pick_write_q;
      evt_write_o <= pick_valid_q && pick_write_q;
      evt_dmt_o   <= pick_valid_q && !pick_write_q && (rd_pick.kind == MEM_READ_DMT);
    end
  end

  // Two copies of the flit register load the same value, and the kept port copy drives nothing
  // but the port. The hold repair can then pad the port path without delaying the enable
  // feedback or the bandwidth event, and synthesis cannot join the copies or their inverse bits.
  shn_req_flit_t            req_flit_q;
  shn_req_flit_t            req_flit_next;
  (* keep *) shn_req_flit_t req_flit_port_q;

  assign req_flit_next = pick_valid_q ? req_flit : req_flit_q;

  always_ff @(posedge clk_i) begin
    req_flit_q      <= req_flit_next;
    req_flit_port_q <= req_flit_next;
  end

  assign req_flit_o = req_flit_port_q;
  assign bw_evt_valid_o = req_valid_o;
  assign bw_evt_part_o = req_flit_q.part_id;

  // Something waits for the channel or is on its way to it
  assign req_pend_o = pick_valid_q || (rd_waiting != '0) || (wbq_send_req != '0);

  // Write data
  logic wd_busy;

  shn_mem_wdat #(
      .WRITE_TXN(WRITE_TXN)
  ) u_wdat (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .node_id_i        (node_id_i),
      .sent_valid_i     (pick_valid_q && pick_write_q),
      .sent_idx_i       (pick_wbq_q),
      .wbq_lb_i         (wbq_lb),
      .wbq_qos_i        (wbq_qos),
      .wbq_node_i       (wbq_node),
      .wbq_ptl_i        (wbq_ptl),
      .lb_rd_valid_o    (lb_rd_valid_o),
      .lb_rd_o          (lb_rd_o),
      .lb_rd_ready_i    (lb_rd_ready_i),
      .lb_rd_data_i     (lb_rd_data_i),
      .wdat_valid_o     (wdat_valid_o),
      .wdat_flit_o      (wdat_flit_o),
      .wdat_ready_i     (wdat_ready_i),
      .data_done_valid_o(wbq_data_done),
      .data_done_idx_o  (wbq_data_done_idx),
      .busy_o           (wd_busy)
  );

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

  // A beat is registered before it goes to the line buffer, because finding its slot and the
  // line buffer's own port arbitration do not fit in one cycle together. Its slot is done only
  // once the line buffer took the last beat.
  logic             lbw_valid_q;
  logic [TRK_W-1:0] lbw_trk_q;
  logic             lbw_last_q;
  logic             lbw_fire;

  assign lbw_fire = lbw_valid_q && lb_wr_ready_i;
  assign dat_ready_o = !dat_expected || !lbw_valid_q || lb_wr_ready_i;
  assign dat_take = dat_valid_i && dat_expected && (!lbw_valid_q || lb_wr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbw_valid_q <= 1'b0;
      lbw_trk_q   <= '0;
      lbw_last_q  <= 1'b0;
    end else begin
      if (dat_take) begin
        lbw_valid_q <= 1'b1;
        lbw_trk_q   <= dat_trk;
        lbw_last_q  <= dat_last;
      end else if (lb_wr_ready_i) begin
        lbw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_take) begin
      lb_wr_o.lb     <= rd_slot_q[dat_trk].lb;
      lb_wr_o.beat   <= dat_flit_i.data_id;
      lb_wr_o.merge  <= 1'b0;
      lb_wr_o.be     <= dat_flit_i.be;
      lb_wr_o.data   <= dat_flit_i.data;
      lb_wr_o.poison <= dat_flit_i.poison;
      lb_wr_o.err    <= dat_err_beat ? dat_flit_i.resp_err : ERR_OK;
    end
  end

  assign lb_wr_valid_o  = lbw_valid_q;
  assign dat_read_err   = dat_take && dat_last && (dat_err_beat || (rd_err_q[dat_trk] != ERR_OK));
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
      unmapped_valid_o <= cmd_take && !apply_mapped && (!cmd_write || (wbq_write_ok && !apply_q.drop));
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
    unmapped_rec_o.addr <= {apply_line_q, LINE_OFS_W'(0)};
    unmapped_rec_o.info <= {2'b00, apply_q.trk};
  end

  // Completions: one a cycle from the slots that are done, registered. The slot is idle from the
  // cycle its done is seen, so the tracker may send its next command at once.
  logic [N_TRK-1:0] rd_done;
  logic [TRK_W-1:0] done_trk;
  logic             done_any;

  always_comb begin
    done_trk = '0;
    for (int t = N_TRK - 1; t >= 0; t--) begin
      rd_done[t] = (rd_state_q[t] == RD_DONE);
      if (rd_done[t]) begin
        done_trk = TRK_W'(t);
      end
    end
  end

  assign done_any = (rd_done != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o <= '0;
    end else begin
      done_valid_o <= done_any;
      if (done_any) begin
        done_o.trk  <= done_trk;
        done_o.kind <= rd_slot_q[done_trk].kind;
        done_o.err  <= rd_err_q[done_trk];
      end
    end
  end

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= {N_TRK{RD_IDLE}};
      rd_beats_q <= '0;
      for (int unsigned t = 0; t < N_TRK; t++) begin
        rd_err_q[t] <= ERR_OK;
      end
    end else begin
      for (int unsigned t = 0; t < N_TRK; t++) begin
        if (done_any && (done_trk == TRK_W'(t))) begin
          rd_state_q[t] <= RD_IDLE;
        end

        if (dat_take && (dat_trk == TRK_W'(t))) begin
          rd_beats_q[t] <= dat_beats;
          // The done carries NDERR only when both beats were NDERR, else DERR when either beat
          // had an error. A tracker answers NDERR with zero data and takes anything else from the
          // line buffer, where each beat keeps its own error.
          if (rd_beats_q[t] == '0) begin
            rd_err_q[t] <= dat_err_beat ? dat_flit_i.resp_err : ERR_OK;
          end else if ((rd_err_q[t] == ERR_NDERR) && (dat_flit_i.resp_err == ERR_NDERR)) begin
            rd_err_q[t] <= ERR_NDERR;
          end else if ((rd_err_q[t] != ERR_OK) || dat_err_beat) begin
            rd_err_q[t] <= ERR_DERR;
          end
        end

        if (lbw_fire && lbw_last_q && (lbw_trk_q == TRK_W'(t))) begin
          rd_state_q[t] <= RD_DONE;
        end

        if (wbq_notify && (wbq_notify_trk == TRK_W'(t))) begin
          rd_state_q[t] <= RD_DONE;
          rd_err_q[t]   <= wbq_notify_err;
        end

        // A write is done once the queue holds it, or once memory has answered Comp if its
        // tracker waits for that. An unmapped read is done at once. A victim's entry holds
        // another line than its tracker's, and its unmapped error is only a record, because
        // the tracker would take the NDERR into its own response.
        if (cmd_take && (apply_q.trk == TRK_W'(t))) begin
          rd_beats_q[t] <= '0;
          if (cmd_write) begin
            rd_state_q[t] <= apply_q.wait_comp ? RD_WRITE : RD_DONE;
            rd_err_q[t]   <= (wbq_write_ok && !apply_mapped && !apply_q.drop && apply_own_q)
                           ? ERR_NDERR : ERR_OK;
          end else if (!apply_mapped) begin
            rd_state_q[t] <= RD_DONE;
            rd_err_q[t]   <= ERR_NDERR;
          end else begin
            rd_state_q[t] <= RD_SEND;
            rd_err_q[t]   <= ERR_OK;
          end
        end

        // A slot is picked only in RD_SEND, which nothing else above leaves, so the pick can go
        // last. It comes late in the cycle and then meets only the final select.
        if (rd_sent[t]) begin
          rd_state_q[t] <= (rd_slot_q[t].kind == MEM_READ_DMT) ? RD_DONE : RD_DATA;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      rd_slot_q[apply_q.trk].kind <= apply_q.kind;
      rd_slot_q[apply_q.trk].line <= apply_q.line;
      rd_slot_q[apply_q.trk].node <= apply_node;
      rd_slot_q[apply_q.trk].lb <= apply_q.lb;
      rd_slot_q[apply_q.trk].return_nid <= apply_q.return_nid;
      rd_slot_q[apply_q.trk].return_txn_id <= apply_q.return_txn_id;
      rd_slot_q[apply_q.trk].qos <= apply_q.qos;
      rd_slot_q[apply_q.trk].part_id <= apply_q.part_id;
      rd_slot_q[apply_q.trk].excl <= apply_q.exclusive_ok;
      rd_slot_q[apply_q.trk].grant <= apply_q.grant.state;
    end
  end

  assign busy_o = cmd_valid_q || cmd_take || (rd_state_q != {N_TRK{RD_IDLE}}) || pick_valid_q || req_valid_o
                || done_valid_o || !wbq_empty_o || wd_busy || mem_err_valid_o || unmapped_valid_o || lbw_valid_q;

  // Handshakes
  `SHN_ASSERT_HANDSHAKE(a_mem_lb_wr_stable, lb_wr_valid_o, lb_wr_ready_i, lb_wr_o, clk_i, rst_ni)
  `SHN_ASSERT_KNOWN(a_mem_valid_known, {req_valid_o, wdat_valid_o, done_valid_o, lb_free_valid_o,
                                        crd_take_o}, clk_i, rst_ni)

  // Channel state: pending requests keep the unit busy, and every flit names a memory node
  `SHN_ASSERT(a_mem_pend_busy, req_pend_o |-> busy_o, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_mem_tgt_range, req_valid_o && (req_flit_o.tgt_id >= NID_W'(N_MEM)), clk_i,
                    rst_ni)

  // A pick's flit follows two cycles later
  `SHN_ASSERT(a_mem_pick_flit, send |=> ##1 req_valid_o, clk_i, rst_ni)

  // A tracker has one memory command at a time, and a write names a held entry
  `SHN_ASSERT_NEVER(a_mem_cmd_busy_trk, cmd_take && (rd_state_q[apply_q.trk] != RD_IDLE), clk_i,
                    rst_ni)
  `SHN_ASSERT_NEVER(a_mem_write_not_held, cmd_take && cmd_write && !wbq_write_ok, clk_i, rst_ni)
  `SHN_ASSERT(a_mem_last_beat_reads, lbw_fire && lbw_last_q |-> rd_state_q[lbw_trk_q] == RD_DATA,
              clk_i, rst_ni)
  `SHN_ASSERT(a_mem_notify_waits, wbq_notify |-> rd_state_q[wbq_notify_trk] == RD_WRITE, clk_i,
              rst_ni)

  // Cases the tests must reach
  `SHN_COVER(c_mem_no_credit_waits, (rd_state_q != {N_TRK{RD_IDLE}}) && !send, clk_i, rst_ni)
  `SHN_COVER(c_mem_beat_one_first, dat_take && dat_flit_i.data_id && !rd_beats_q[dat_trk][0],
             clk_i, rst_ni)
  `SHN_COVER(c_mem_partial_write, (wbq_sent & wbq_ptl) != '0, clk_i, rst_ni)
  `SHN_COVER(c_mem_write_waits_comp, wbq_notify, clk_i, rst_ni)

endmodule
