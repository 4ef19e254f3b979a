// Line buffers and the mesh response paths
//
// Inbound RSP and DAT flits are always taken, and each is checked against its tracker before it
// goes anywhere. A flit for no live tracker is dropped as an idle-tracker error. CompAck and
// write data become tracker events, and snoop answers go to the snoop engine. A DAT flit waits
// one cycle in a stage register, where write data is checked against its tracker and snoop data
// gets the snoop engine's verdict, and only an expected beat is written into the line buffer.
// Outbound, one arbiter feeds RSP out and another feeds DAT out with SLC hit beats and
// line-buffer CompData, keeping the two beats of a line together.
module shn_data_buf
  import shn_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [NID_W-1:0]           node_id_i,
    input  shn_pwr_e                            lb_pwr_i,
    input  logic                                alloc_req_i,
    input  logic                                alloc_pair_i,
    output logic                                alloc_ready_o,
    output logic                                alloc_pair_ready_o,
    output logic          [ LB_W-1:0]           alloc_idx_o,
    output logic          [ LB_W-1:0]           alloc_pair_idx_o,
    input  logic          [      1:0]           free_valid_i,
    input  logic          [      1:0][LB_W-1:0] free_idx_i,
    input  logic          [      2:0]           wr_valid_i,
    input  shn_lb_wr_t    [      2:0]           wr_i,
    output logic          [      2:0]           wr_ready_o,
    input  logic          [      2:0]           rd_valid_i,
    input  shn_lb_rd_t    [      2:0]           rd_i,
    output logic          [      2:0]           rd_ready_o,
    output shn_lb_data_t  [      2:0]           rd_data_o,
    input  logic          [N_TRK-1:0][LB_W-1:0] trk_lb_i,
    input  logic          [N_TRK-1:0][LB_W-1:0] trk_wdata_lb_i,
    input  logic          [ N_LB-1:0]           lb_fill_i,
    input  logic          [N_TRK-1:0]           trk_busy_i,
    input  logic          [N_TRK-1:0]           trk_wdata_i,
    input  logic          [N_TRK-1:0]           trk_snoop_i,
    input  logic                                rsp_in_valid_i,
    input  shn_rsp_flit_t                       rsp_in_flit_i,
    output logic                                rsp_in_ready_o,
    input  logic                                dat_in_valid_i,
    input  shn_dat_flit_t                       dat_in_flit_i,
    output logic                                dat_in_ready_o,
    input  logic                                rsp_cmd_valid_i,
    input  shn_rsp_cmd_t                        rsp_cmd_i,
    output logic                                rsp_cmd_ready_o,
    input  logic                                ing_rsp_valid_i,
    input  shn_rsp_flit_t                       ing_rsp_flit_i,
    output logic                                ing_rsp_ready_o,
    input  logic                                da_dat_valid_i,
    input  shn_dat_flit_t                       da_dat_flit_i,
    output logic                                da_dat_ready_o,
    output logic                                rsp_out_valid_o,
    output shn_rsp_flit_t                       rsp_out_flit_o,
    input  logic                                rsp_out_ready_i,
    output logic                                dat_out_valid_o,
    output shn_dat_flit_t                       dat_out_flit_o,
    input  logic                                dat_out_ready_i,
    output logic          [      2:0]           ev_valid_o,
    output shn_trk_ev_t   [      2:0]           ev_o,
    output logic                                snp_rsp_valid_o,
    output shn_rsp_flit_t                       snp_rsp_flit_o,
    output logic                                snp_dat_valid_o,
    output shn_dat_flit_t                       snp_dat_flit_o,
    input  logic                                snp_dat_ok_i,
    output logic          [      1:0]           proto_err_o,
    output logic          [      1:0]           proto_idle_o,
    output logic                                busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned N_PORT = 4;
  localparam int unsigned P_OWN = 3;
  localparam int unsigned LBCD_DEPTH = 4;

  // Line-buffer pool; port 3 is this unit's own DAT-in writes and DAT-out reads
  logic         [N_PORT-1:0] pool_wr_valid;
  shn_lb_wr_t   [N_PORT-1:0] pool_wr;
  logic         [N_PORT-1:0] pool_wr_commit;
  logic         [N_PORT-1:0] pool_wr_ready;
  logic         [N_PORT-1:0] pool_rd_valid;
  shn_lb_rd_t   [N_PORT-1:0] pool_rd;
  logic         [N_PORT-1:0] pool_rd_ready;
  shn_lb_data_t [N_PORT-1:0] pool_rd_data;
  logic                      pool_busy;
  logic         [BEATS-1:0]  pool_fixed_ready;

  logic                      own_wr_valid;
  shn_lb_wr_t                own_wr;
  logic                      own_wr_commit;
  logic                      own_rd_valid;
  shn_lb_rd_t                own_rd;

  assign pool_wr_valid = {own_wr_valid, wr_valid_i};
  assign pool_wr       = {own_wr, wr_i};
  assign pool_wr_commit = {own_wr_commit, 3'b111};
  assign wr_ready_o    = pool_wr_ready[2:0];
  assign pool_rd_valid = {own_rd_valid, rd_valid_i};
  assign pool_rd       = {own_rd, rd_i};
  assign rd_ready_o    = pool_rd_ready[2:0];
  assign rd_data_o     = pool_rd_data[2:0];

  // Port 0 is the data array, whose SLC line reads merge under a partial write when the tracker
  // asks for it
  shn_lb_pool #(
      .N_WR      (N_PORT),
      .N_RD      (N_PORT),
      .FILL_PORTS(N_PORT'(1))
  ) u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pwr_i        (lb_pwr_i),
      .alloc_req_i  (alloc_req_i),
      .alloc_pair_i (alloc_pair_i),
      .alloc_ready_o(alloc_ready_o),
      .alloc_pair_ready_o(alloc_pair_ready_o),
      .alloc_idx_o  (alloc_idx_o),
      .alloc_pair_idx_o(alloc_pair_idx_o),
      .free_valid_i (free_valid_i),
      .free_idx_i   (free_idx_i),
      .fill_lb_i    (lb_fill_i),
      .wr_valid_i   (pool_wr_valid),
      .wr_i         (pool_wr),
      .wr_commit_i  (pool_wr_commit),
      .wr_ready_o   (pool_wr_ready),
      .rd_valid_i   (pool_rd_valid),
      .rd_i         (pool_rd),
      .rd_ready_o   (pool_rd_ready),
      .rd_data_o    (pool_rd_data),
      .fixed_ready_o(pool_fixed_ready),
      .busy_o       (pool_busy)
  );

  // RSP in
  logic [TRK_W-1:0] rsp_trk;
  logic             rsp_live;
  logic             rsp_is_ack;
  logic             rsp_is_snp;

  assign rsp_in_ready_o = 1'b1;
  assign rsp_trk = rsp_in_flit_i.txn_id[TRK_W-1:0];
  assign rsp_live = (32'(rsp_in_flit_i.txn_id) < N_TRK) && trk_busy_i[rsp_trk];
  assign rsp_is_ack = (rsp_in_flit_i.opcode == RSP_COMP_ACK);
  assign rsp_is_snp = rsp_in_flit_i.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED};

  // DAT in: the stage register
  logic          dq_valid_q;
  shn_dat_flit_t dq_q;
  logic          dq_go;
  logic          dat_take;

  assign dq_go = dq_valid_q && pool_fixed_ready[dq_q.data_id];
  assign dat_in_ready_o = !dq_valid_q || dq_go;
  assign dat_take = dat_in_valid_i && dat_in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_valid_q <= 1'b0;
    end else if (dat_in_ready_o) begin
      dq_valid_q <= dat_in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_take) begin
      dq_q <= dat_in_flit_i;
    end
  end

  // DAT checks, on the staged flit
  logic                        dat_live;
  logic                        dat_is_wdata;
  logic                        dat_is_snp;
  logic                        dat_is_cancel;
  logic                        dat_wd_expected;
  logic                        dat_wd_ok;
  logic                        dat_lost;
  logic                        dat_snp_slot;
  logic                        dat_bad;
  logic [TRK_W-1:0]            dat_trk;
  logic [N_TRK-1:0][BEATS-1:0] wd_seen_q;
  logic [N_TRK-1:0]            wd_poison_q;
  logic                        wd_both;
  logic        [1:0]           in_ev_valid_q;
  shn_trk_ev_t [1:0]           in_ev_q;

  assign dat_trk = dq_q.txn_id[TRK_W-1:0];
  assign dat_live = (32'(dq_q.txn_id) < N_TRK) && trk_busy_i[dat_trk];
  assign dat_is_wdata = dq_q.opcode inside {DAT_COPY_BACK_WR, DAT_NON_COPY_BACK_WR};
  assign dat_is_snp = dq_q.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED};
  assign dat_is_cancel = (dq_q.opcode == DAT_WRITE_DATA_CANCEL);

  // The tracker still shows the expectation that the last beat's event, one cycle old, clears
  assign dat_wd_expected = trk_wdata_i[dat_trk] && !wd_seen_q[dat_trk][dq_q.data_id]
                         && !(in_ev_valid_q[1] && (in_ev_q[1].trk == dat_trk));
  assign dat_wd_ok = dat_live && (dat_is_wdata || dat_is_cancel) && dat_wd_expected;
  assign dat_bad = !dat_live || !(dat_wd_ok || dat_is_snp);

  // Copy-back data in state I is never used, and leaving the buffer empty keeps it out of memory
  assign dat_lost = (dq_q.opcode == DAT_COPY_BACK_WR) && (dq_q.resp.state == ST_I);

  // A snoop data beat takes its bank whenever its tracker has a snoop out, because the snoop
  // engine's verdict comes too late for the pool's arbitration. The verdict goes to the pool as
  // the commit bit alone, so a refused beat may cost its bank a read cycle but writes nothing.
  assign dat_snp_slot = dat_live && dat_is_snp && trk_snoop_i[dat_trk];
  assign own_wr_valid = dq_go && ((dat_wd_ok && dat_is_wdata && !dat_lost) || dat_snp_slot);
  assign own_wr_commit = !dat_is_snp || snp_dat_ok_i;

  always_comb begin
    // An atomic's operand has a buffer of its own beside the old line's
    own_wr.lb     = dat_is_snp ? trk_lb_i[dat_trk] : trk_wdata_lb_i[dat_trk];
    own_wr.beat   = dq_q.data_id;
    // Snoop data fills in around write data that landed first
    own_wr.merge  = dat_is_snp;
    own_wr.be     = dq_q.be;
    own_wr.data   = dq_q.data;
    own_wr.poison = dq_q.poison;
    own_wr.err    = ERR_OK;
  end

  // The snoop engine judges a beat in the cycle it leaves the stage
  assign snp_dat_valid_o = dq_go && dat_live && dat_is_snp;
  assign snp_dat_flit_o  = dq_q;

  // Write data and WriteDataCancel both come as two beats; the event follows the second
  assign wd_both = wd_seen_q[dat_trk][!dq_q.data_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_seen_q   <= '0;
      wd_poison_q <= '0;
    end else if (dq_go && dat_wd_ok) begin
      if (!wd_both) begin
        wd_seen_q[dat_trk][dq_q.data_id] <= 1'b1;
        wd_poison_q[dat_trk] <= (dq_q.poison != '0);
      end else begin
        wd_seen_q[dat_trk]   <= '0;
        wd_poison_q[dat_trk] <= 1'b0;
      end
    end
  end

  // Inbound events, snoop responses and drops, one cycle after the check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ev_valid_q   <= '0;
      in_ev_q         <= '0;
      snp_rsp_valid_o <= 1'b0;
      snp_rsp_flit_o  <= '0;
      proto_err_o     <= '0;
      proto_idle_o    <= '0;
    end else begin
      in_ev_valid_q[0] <= rsp_in_valid_i && rsp_live && rsp_is_ack;
      in_ev_q[0] <= '{
          trk: rsp_trk,
          ev: EV_COMP_ACK,
          resp: rsp_in_flit_i.resp,
          poison: 1'b0
      };
      in_ev_valid_q[1] <= dq_go && dat_wd_ok && wd_both;
      if (dq_go) begin
        in_ev_q[1] <= '{
            trk: dat_trk,
            ev: dat_is_cancel ? EV_WDATA_CANCEL : EV_WDATA,
            resp: dq_q.resp,
            poison: wd_poison_q[dat_trk] || (dq_q.poison != '0)
        };
      end
      snp_rsp_valid_o <= rsp_in_valid_i && rsp_live && rsp_is_snp;
      if (rsp_in_valid_i && rsp_live && rsp_is_snp) begin
        snp_rsp_flit_o <= rsp_in_flit_i;
      end
      proto_err_o[0]  <= rsp_in_valid_i && !(rsp_live && (rsp_is_ack || rsp_is_snp));
      proto_idle_o[0] <= rsp_in_valid_i && !rsp_live;
      proto_err_o[1]  <= dq_go && dat_bad;
      proto_idle_o[1] <= dq_go && !dat_live;
    end
  end

  // Tracker responses: RSP kinds to the RSP arbiter, CompData kinds to the line-buffer reader
  logic cmd_is_data;
  logic rsp_cmd_valid;
  logic rsp_cmd_ready;
  logic lbcd_cmd_ready;
  logic rsp_sent_valid;
  logic [TRK_W-1:0] rsp_sent_trk;
  logic rsp_arb_busy;
  logic pend_rsp_q;
  logic [TRK_W-1:0] pend_rsp_trk_q;
  logic pend_dat_q;
  logic [TRK_W-1:0] pend_dat_trk_q;

  assign cmd_is_data = rsp_cmd_i.kind inside {RC_COMP_DATA_LB, RC_COMP_DATA_ERR};
  assign rsp_cmd_valid = rsp_cmd_valid_i && !cmd_is_data;
  assign rsp_cmd_ready_o = cmd_is_data ? lbcd_cmd_ready : rsp_cmd_ready;

  shn_rsp_arb u_rsp_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .node_id_i   (node_id_i),
      .ing_valid_i (ing_rsp_valid_i),
      .ing_flit_i  (ing_rsp_flit_i),
      .ing_ready_o (ing_rsp_ready_o),
      .cmd_valid_i (rsp_cmd_valid),
      .cmd_i       (rsp_cmd_i),
      .cmd_ready_o (rsp_cmd_ready),
      .sent_hold_i (pend_rsp_q),
      .sent_valid_o(rsp_sent_valid),
      .sent_trk_o  (rsp_sent_trk),
      .out_valid_o (rsp_out_valid_o),
      .out_flit_o  (rsp_out_flit_o),
      .out_ready_i (rsp_out_ready_i),
      .busy_o      (rsp_arb_busy)
  );

  // Line-buffer CompData: read both beats, then hand them to the DAT-out arbiter
  typedef struct packed {
    shn_dat_flit_t    flit;
    logic [TRK_W-1:0] trk;
  } lbcd_ent_t;

  logic                                     lbcd_valid_q;
  shn_rsp_cmd_t                             lbcd_cmd_q;
  logic                                     lbcd_beat_q;
  logic                                     lbcd_rd_q;
  logic                                     lbcd_rd_beat_q;
  logic                                     lbcd_push;
  lbcd_ent_t                                lbcd_in;
  logic                                     lbcd_push_ready;
  logic                                     lbcd_head_valid;
  lbcd_ent_t                                lbcd_head;
  logic                                     lbcd_pop;
  logic          [$clog2(LBCD_DEPTH+1)-1:0] lbcd_count;
  logic                                     lbcd_room;
  logic                                     lbcd_step;
  shn_dat_flit_t                            lbcd_flit;

  assign lbcd_cmd_ready = !lbcd_valid_q;
  assign lbcd_room = (32'(lbcd_count) + 32'(lbcd_rd_q)) < LBCD_DEPTH;
  assign own_rd_valid = lbcd_valid_q && (lbcd_cmd_q.kind == RC_COMP_DATA_LB) && lbcd_room;
  assign own_rd = '{lb: lbcd_cmd_q.lb, beat: lbcd_beat_q};
  assign lbcd_step = lbcd_valid_q && ((lbcd_cmd_q.kind == RC_COMP_DATA_LB) ? pool_rd_ready[P_OWN]
                                                                           : lbcd_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbcd_valid_q   <= 1'b0;
      lbcd_cmd_q     <= '0;
      lbcd_beat_q    <= 1'b0;
      lbcd_rd_q      <= 1'b0;
      lbcd_rd_beat_q <= 1'b0;
    end else begin
      if (rsp_cmd_valid_i && cmd_is_data && lbcd_cmd_ready) begin
        lbcd_valid_q <= 1'b1;
        lbcd_cmd_q   <= rsp_cmd_i;
        lbcd_beat_q  <= 1'b0;
      end else if (lbcd_step) begin
        lbcd_beat_q <= !lbcd_beat_q;
        if (lbcd_beat_q) begin
          lbcd_valid_q <= 1'b0;
        end
      end
      lbcd_rd_q <= lbcd_step && (lbcd_cmd_q.kind == RC_COMP_DATA_LB);
      lbcd_rd_beat_q <= lbcd_beat_q;
    end
  end

  // The header is still in the command register when the read data returns
  shn_rsp_cmd_t lbcd_hdr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbcd_hdr_q <= '0;
    end else begin
      if (lbcd_step) begin
        lbcd_hdr_q <= lbcd_cmd_q;
      end
    end
  end

  // The line-buffer index and the kind are not part of the flit
  /* verilator lint_off UNUSEDSIGNAL */
  shn_rsp_cmd_t hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic from_lb;
    from_lb            = lbcd_rd_q;
    hdr                = from_lb ? lbcd_hdr_q : lbcd_cmd_q;
    lbcd_flit          = '0;
    lbcd_flit.qos      = hdr.qos;
    lbcd_flit.tgt_id   = hdr.tgt_id;
    lbcd_flit.src_id   = node_id_i;
    lbcd_flit.txn_id   = hdr.txn_id;
    lbcd_flit.home_nid = node_id_i;
    lbcd_flit.opcode   = DAT_COMP_DATA;
    lbcd_flit.resp     = hdr.resp;
    lbcd_flit.dbid     = TXN_W'(hdr.trk);
    lbcd_flit.be       = '1;
    // A data error belongs to its beat. The tracker's DERR only says that some beat of the line
    // has one, so a clean beat goes out with OK. Poison alone is no error, and an NDERR beat
    // carries zero data. Under DERR a beat that never got data (an atomic's old line read from
    // an unmapped address) goes out as NDERR with zero data.
    if (from_lb) begin
      lbcd_flit.data_id  = lbcd_rd_beat_q;
      lbcd_flit.data     = pool_rd_data[P_OWN].data;
      lbcd_flit.poison   = pool_rd_data[P_OWN].poison;
      lbcd_flit.resp_err = hdr.resp_err;
      if (pool_rd_data[P_OWN].err != ERR_OK) begin
        lbcd_flit.resp_err = pool_rd_data[P_OWN].err;
      end else if ((hdr.resp_err == ERR_DERR) && (pool_rd_data[P_OWN].be == '0)) begin
        lbcd_flit.resp_err = ERR_NDERR;
        lbcd_flit.data     = '0;
        lbcd_flit.poison   = '0;
      end else if (hdr.resp_err == ERR_DERR) begin
        lbcd_flit.resp_err = ERR_OK;
      end
      if (pool_rd_data[P_OWN].err == ERR_NDERR) begin
        lbcd_flit.data = '0;
      end
    end else begin
      lbcd_flit.data_id  = lbcd_beat_q;
      lbcd_flit.resp_err = hdr.resp_err;
    end
    lbcd_in.flit = lbcd_flit;
    lbcd_in.trk  = hdr.trk;
  end

  // An error response pushes its zero beats directly, never in the cycle a read returns
  assign lbcd_push = lbcd_rd_q
                  || (lbcd_valid_q && (lbcd_cmd_q.kind == RC_COMP_DATA_ERR) && lbcd_room);

  shn_fifo #(
      .T    (lbcd_ent_t),
      .DEPTH(LBCD_DEPTH)
  ) u_lbcd_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lbcd_push),
      .push_data_i (lbcd_in),
      .push_ready_o(lbcd_push_ready),
      .pop_valid_o (lbcd_head_valid),
      .pop_data_o  (lbcd_head),
      .pop_ready_i (lbcd_pop),
      .count_o     (lbcd_count)
  );

  // DAT-out arbiter; a line's second beat follows its first from the same source
  logic                      dout_valid_q;
  shn_dat_flit_t             dout_flit_q;
  logic                      dout_from_lb_q;
  logic          [TRK_W-1:0] dout_trk_q;
  logic                      dout_load;
  logic                      lock_q;
  logic                      lock_lb_q;
  logic                      prefer_lb_q;
  logic                      pick_lb;
  logic                      pick_da;
  logic                      dat_sent_valid;

  assign dat_out_valid_o = dout_valid_q && !(dout_from_lb_q && dout_flit_q.data_id && pend_dat_q);
  assign dat_out_flit_o = dout_flit_q;
  assign dout_load = !dout_valid_q || (dat_out_valid_o && dat_out_ready_i);

  always_comb begin
    pick_lb = 1'b0;
    pick_da = 1'b0;
    if (lock_q) begin
      pick_lb = lock_lb_q && lbcd_head_valid;
      pick_da = !lock_lb_q && da_dat_valid_i;
    end else if (lbcd_head_valid && (prefer_lb_q || !da_dat_valid_i)) begin
      pick_lb = 1'b1;
    end else begin
      pick_da = da_dat_valid_i;
    end
  end

  assign da_dat_ready_o = dout_load && pick_da;
  assign lbcd_pop = dout_load && pick_lb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_valid_q   <= 1'b0;
      dout_flit_q    <= '0;
      dout_from_lb_q <= 1'b0;
      dout_trk_q     <= '0;
      lock_q         <= 1'b0;
      lock_lb_q      <= 1'b0;
      prefer_lb_q    <= 1'b0;
    end else if (dout_load) begin
      dout_valid_q <= pick_lb || pick_da;
      if (pick_lb) begin
        dout_flit_q    <= lbcd_head.flit;
        dout_from_lb_q <= 1'b1;
        dout_trk_q     <= lbcd_head.trk;
        lock_q         <= !lbcd_head.flit.data_id;
        lock_lb_q      <= 1'b1;
        prefer_lb_q    <= 1'b0;
      end else if (pick_da) begin
        dout_flit_q    <= da_dat_flit_i;
        dout_from_lb_q <= 1'b0;
        lock_q         <= !da_dat_flit_i.data_id;
        lock_lb_q      <= 1'b0;
        prefer_lb_q    <= 1'b1;
      end
    end
  end

  assign dat_sent_valid = dat_out_valid_o && dat_out_ready_i && dout_from_lb_q
                       && dout_flit_q.data_id;

  // Response-sent events: RSP first; each source waits while its own event is unreported
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_rsp_q     <= 1'b0;
      pend_rsp_trk_q <= '0;
      pend_dat_q     <= 1'b0;
      pend_dat_trk_q <= '0;
    end else begin
      if (pend_rsp_q) begin
        pend_rsp_q <= 1'b0;
      end else if (pend_dat_q) begin
        pend_dat_q <= 1'b0;
      end
      if (rsp_sent_valid) begin
        pend_rsp_q     <= 1'b1;
        pend_rsp_trk_q <= rsp_sent_trk;
      end
      if (dat_sent_valid) begin
        pend_dat_q     <= 1'b1;
        pend_dat_trk_q <= dout_trk_q;
      end
    end
  end

  shn_trk_ev_t sent_ev;

  assign sent_ev = '{
          trk: pend_rsp_q ? pend_rsp_trk_q : pend_dat_trk_q,
          ev: EV_RSP_SENT,
          resp: '0,
          poison: 1'b0
      };
  assign ev_valid_o = {pend_rsp_q || pend_dat_q, in_ev_valid_q};
  assign ev_o = {sent_ev, in_ev_q};

  assign busy_o = pool_busy || rsp_arb_busy || lbcd_valid_q || lbcd_rd_q || lbcd_head_valid
               || dout_valid_q || pend_rsp_q || pend_dat_q || (in_ev_valid_q != '0)
               || snp_rsp_valid_o || dq_valid_q || (proto_err_o != '0);

  // Checks
  `SHN_ASSERT(a_lbcd_room, lbcd_push |-> lbcd_push_ready, clk_i, rst_ni)
  `SHN_ASSERT(a_lbcd_one_push, !(lbcd_rd_q && lbcd_valid_q && lbcd_cmd_q.kind == RC_COMP_DATA_ERR),
              clk_i, rst_ni)
  // Inbound data waits only for a merging write to finish in its bank, and a staged beat that
  // leaves is always written
  `SHN_ASSERT(a_dat_in_drained, dat_in_valid_i && !dat_in_ready_o |-> pool_busy, clk_i, rst_ni)
  `SHN_ASSERT(a_dat_stage_written, own_wr_valid |-> pool_wr_ready[P_OWN], clk_i, rst_ni)
  `SHN_ASSERT(a_snp_dat_has_slot, snp_dat_valid_o && snp_dat_ok_i |-> dat_snp_slot, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_rsp_pend_lost, rsp_sent_valid && pend_rsp_q, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_dat_pend_lost, dat_sent_valid && pend_dat_q, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_dat_out_stable, dat_out_valid_o, dat_out_ready_i, dat_out_flit_o, clk_i,
                        rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_da_dat_stable, da_dat_valid_i, da_dat_ready_o, da_dat_flit_i, clk_i,
                        rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_rsp_cmd_stable, rsp_cmd_valid_i, rsp_cmd_ready_o, rsp_cmd_i, clk_i,
                        rst_ni)

endmodule
