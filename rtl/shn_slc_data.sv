// SLC data array: sixteen single-port way RAMs with SECDED per 64-bit word
//
// Hit reads (DA_READ_OUT), line-buffer reads and swaps with the scrub steps (DA_READ_LB,
// DA_SWAP_LB), and line-buffer writes (DA_WRITE_LB) run in three engines with their own queues, so
// hits, old lines coming in and merged lines going out proceed together as long as they use
// different ways in a cycle. Each read pipeline is
// RAM read, syndrome, correct; a corrected or poisoned word is written back through a small fix-up
// queue that has priority on its way. Line-buffer data for a way write is registered once and then
// written with priority over every other access. The way arbitration is registered in front of
// the RAMs, so every access reaches its RAM one cycle after it wins.
module shn_slc_data
  import shn_pkg::*;
  import shn_secded_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic          [    NID_W-1:0] node_id_i,
    input  shn_pwr_e      [ N_WAYGRP-1:0] grp_pwr_i,
    input  logic                          cmd_valid_i,
    input  shn_da_cmd_t                   cmd_i,
    output logic                          cmd_ready_o,
    output logic                          done_valid_o,
    output shn_da_done_t                  done_o,
    output logic                          dat_valid_o,
    output shn_dat_flit_t                 dat_flit_o,
    input  logic                          dat_ready_i,
    output logic                          lb_wr_valid_o,
    output shn_lb_wr_t                    lb_wr_o,
    input  logic                          lb_wr_ready_i,
    output logic                          lb_rd_valid_o,
    output shn_lb_rd_t                    lb_rd_o,
    input  logic                          lb_rd_ready_i,
    // A beat's read error means nothing to a write
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_lb_data_t                  lb_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          scrub_valid_o,
    output logic          [SLC_SET_W-1:0] scrub_set_o,
    input  logic                          scrub_ready_i,
    input  logic                          scrub_res_valid_i,
    input  logic          [ SLC_WAYS-1:0] scrub_res_ways_i,
    input  logic                          scrub_due_i,
    output logic                          scrub_busy_o,
    output logic                          scrub_active_o,
    output logic          [ N_WAYGRP-1:0] grp_pending_o,
    output logic                          ce_valid_o,
    output shn_err_rec_t                  ce_rec_o,
    output logic                          ue_valid_o,
    output shn_err_rec_t                  ue_rec_o,
    output logic                          evt_ce_o,
    output logic                          evt_ue_o,
    output logic                          busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned ROWS = SLC_SETS * BEATS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned RAM_W = WORDS_PER_BEAT * SEC_CODE_W;
  localparam int unsigned OUT_Q_DEPTH = 8;
  localparam int unsigned LB_Q_DEPTH = 8;
  // Each holds the three reads a pipeline has in flight plus two, so that a hit stream and a fill
  // stream each keep one read a cycle
  localparam int unsigned OUT_BUF_DEPTH = 5;
  localparam int unsigned LBW_BUF_DEPTH = 5;
  localparam int unsigned FIX_DEPTH = 5;
  localparam int unsigned N_PIPE = 2;
  localparam int unsigned P_OUT = 0;
  localparam int unsigned P_LB = 1;
  localparam int unsigned GRP_CNT_W = 5;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_BEAT);

  typedef shn_ecc_word_t [WORDS_PER_BEAT-1:0] ram_row_t;

  typedef enum logic [1:0] {
    DEST_OUT,
    DEST_LB,
    DEST_SCRUB
  } rd_dest_e;

  // One beat read travelling down a read pipeline
  typedef struct packed {
    rd_dest_e             dest;
    logic                 fix_en;
    logic [1:0]           seq;
    logic                 last;
    logic [TRK_W-1:0]     trk;
    shn_da_op_e           op;
    logic [SLC_SET_W-1:0] set;
    logic [WAY_W-1:0]     way;
    logic                 beat;
    logic [LB_W-1:0]      lb;
    logic [LINE_W-1:0]    line;
    logic [NID_W-1:0]     tgt_id;
    logic [TXN_W-1:0]     txn_id;
    logic [QOS_W-1:0]     qos;
    shn_resp_t            resp;
    shn_resp_err_e        resp_err;
  } rd_ctx_t;

  typedef struct packed {
    logic [WAY_W-1:0]          way;
    logic [ROW_W-1:0]          row;
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
  } fix_t;

  typedef struct packed {
    shn_dat_flit_t    flit;
    logic             last;
    logic [TRK_W-1:0] trk;
    logic [WAY_W-1:0] way;
    logic             line_poison;
  } out_ent_t;

  typedef struct packed {
    shn_lb_wr_t       wr;
    logic             last;
    logic [TRK_W-1:0] trk;
    shn_da_op_e       op;
    logic [1:0]       seq;
    logic [WAY_W-1:0] way;
    logic             line_poison;
  } lbw_ent_t;

  typedef struct packed {
    logic             valid;
    logic [TRK_W-1:0] trk;
    shn_da_op_e       op;
    logic [WAY_W-1:0] way;
    logic             poison;
  } done_ent_t;

  function automatic ram_row_t encode_row(input logic [DATA_W-1:0] data,
                                          input logic [WORDS_PER_BEAT-1:0] poison);
    ram_row_t row;
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      row[w].data   = data[w*WORD_W+:WORD_W];
      row[w].poison = poison[w];
      row[w].check  = sec_encode({poison[w], data[w*WORD_W+:WORD_W]});
    end
    return row;
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [SLC_SET_W-1:0] set, input logic beat);
    return {set, beat};
  endfunction

  function automatic logic [N_WAYGRP-1:0] grp_of(input logic [WAY_W-1:0] way);
    return N_WAYGRP'(1) << (way / WAY_W'(WAYS_PER_GRP));
  endfunction

  // Command queues
  logic                                    out_q_push;
  logic                                    out_q_ready;
  logic                                    out_q_valid;
  logic                                    o_direct;
  shn_da_cmd_t                             o_head;
  shn_da_cmd_t                             out_q_head;
  logic                                    out_q_pop;
  logic                                    lb_q_push;
  logic                                    lb_q_ready;
  logic                                    lb_q_valid;
  shn_da_cmd_t                             lb_q_head;
  logic                                    lb_q_pop;
  logic                                    cmd_is_out;
  logic                                    cmd_is_write;
  logic                                    wr_q_push;
  logic                                    wr_q_ready;
  logic                                    wr_q_valid;
  shn_da_cmd_t                             wr_q_head;
  logic                                    wr_q_pop;
  logic        [ $clog2(LB_Q_DEPTH+1)-1:0] wr_q_count;
  logic        [$clog2(OUT_Q_DEPTH+1)-1:0] out_q_count;
  logic        [ $clog2(LB_Q_DEPTH+1)-1:0] lb_q_count;

  assign cmd_is_out   = (cmd_i.op == DA_READ_OUT);
  assign cmd_is_write = (cmd_i.op == DA_WRITE_LB);
  assign cmd_ready_o  = cmd_is_out ? out_q_ready : (cmd_is_write ? wr_q_ready : lb_q_ready);
  assign out_q_push   = cmd_valid_i && cmd_is_out;
  assign wr_q_push    = cmd_valid_i && cmd_is_write;
  assign lb_q_push    = cmd_valid_i && !cmd_is_out && !cmd_is_write;

  shn_fifo #(
      .T    (shn_da_cmd_t),
      .DEPTH(OUT_Q_DEPTH)
  ) u_out_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_q_push),
      .push_data_i (cmd_i),
      .push_ready_o(out_q_ready),
      .pop_valid_o (out_q_valid),
      .pop_data_o  (out_q_head),
      .pop_ready_i (out_q_pop),
      .count_o     (out_q_count)
  );

  shn_fifo #(
      .T    (shn_da_cmd_t),
      .DEPTH(LB_Q_DEPTH)
  ) u_lb_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lb_q_push),
      .push_data_i (cmd_i),
      .push_ready_o(lb_q_ready),
      .pop_valid_o (lb_q_valid),
      .pop_data_o  (lb_q_head),
      .pop_ready_i (lb_q_pop),
      .count_o     (lb_q_count)
  );

  // Writes to a way never wait behind old-line reads. Commands of different trackers never share
  // a way, because each tracker locks the ways it uses, so the queues need no order between them.
  shn_fifo #(
      .T    (shn_da_cmd_t),
      .DEPTH(LB_Q_DEPTH)
  ) u_wr_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_q_push),
      .push_data_i (cmd_i),
      .push_ready_o(wr_q_ready),
      .pop_valid_o (wr_q_valid),
      .pop_data_o  (wr_q_head),
      .pop_ready_i (wr_q_pop),
      .count_o     (wr_q_count)
  );

  // Way RAMs, driven from registers. The arbitration in front of them is several levels deep and
  // each address bit fans out to every macro of its way, so the two do not fit in one cycle.
  logic     [SLC_WAYS-1:0]            way_req;
  logic     [SLC_WAYS-1:0]            way_we;
  logic     [SLC_WAYS-1:0][ROW_W-1:0] way_addr;
  ram_row_t [SLC_WAYS-1:0]            way_wdata;
  logic     [SLC_WAYS-1:0]            way_req_q;
  logic     [SLC_WAYS-1:0]            way_we_q;
  logic     [SLC_WAYS-1:0][ROW_W-1:0] way_addr_q;
  ram_row_t [SLC_WAYS-1:0]            way_wdata_q;
  ram_row_t [SLC_WAYS-1:0]            way_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_req_q <= '0;
      way_we_q  <= '0;
    end else begin
      way_req_q <= way_req;
      way_we_q  <= way_we;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      if (way_req[w]) begin
        way_addr_q[w]  <= way_addr[w];
        way_wdata_q[w] <= way_wdata[w];
      end
    end
  end

  for (genvar w = 0; w < SLC_WAYS; w++) begin : g_way
    shn_ram_sp #(
        .WIDTH(RAM_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .pwr_i  (grp_pwr_i[w/WAYS_PER_GRP]),
        .req_i  (way_req_q[w]),
        .we_i   (way_we_q[w]),
        .addr_i (way_addr_q[w]),
        .wdata_i(way_wdata_q[w]),
        .rdata_o(way_rdata[w])
    );
  end

  // Read pipelines: [0] hit data out, [1] line-buffer engine and scrub
  logic    [N_PIPE-1:0]                                      iss_fire;
  rd_ctx_t [N_PIPE-1:0]                                      iss_ctx;
  logic    [N_PIPE-1:0][               1:0]                  pipe_inflight;
  logic    [N_PIPE-1:0]                                      c2_valid_q;
  rd_ctx_t [N_PIPE-1:0]                                      c2_ctx_q;
  logic    [N_PIPE-1:0][WORDS_PER_BEAT-1:0][SEC_CHECK_W-1:0] c2_syn_q;
  logic    [N_PIPE-1:0][        DATA_W-1:0]                  c2_data;
  logic    [N_PIPE-1:0][WORDS_PER_BEAT-1:0]                  c2_poison;
  logic    [N_PIPE-1:0][WORDS_PER_BEAT-1:0]                  c2_ce;
  logic    [N_PIPE-1:0][WORDS_PER_BEAT-1:0]                  c2_ue;
  logic    [N_PIPE-1:0]                                      c2_line_poison;

  for (genvar p = 0; p < N_PIPE; p++) begin : g_pipe
    shn_slc_rd_pipe #(
        .CTX_T(rd_ctx_t)
    ) u_pipe (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .iss_valid_i  (iss_fire[p]),
        .iss_way_i    (iss_ctx[p].way),
        .iss_beat_i   (iss_ctx[p].beat),
        .iss_ctx_i    (iss_ctx[p]),
        .way_rdata_i  (way_rdata),
        .inflight_o   (pipe_inflight[p]),
        .valid_o      (c2_valid_q[p]),
        .ctx_o        (c2_ctx_q[p]),
        .data_o       (c2_data[p]),
        .poison_o     (c2_poison[p]),
        .ce_o         (c2_ce[p]),
        .ue_o         (c2_ue[p]),
        .syndrome_o   (c2_syn_q[p]),
        .line_poison_o(c2_line_poison[p])
    );
  end

  // Fix-up queues: corrected or newly poisoned words go back to their row
  logic [N_PIPE-1:0]                          fix_push;
  fix_t [N_PIPE-1:0]                          fix_in;
  logic [N_PIPE-1:0]                          fix_push_ready;
  logic [N_PIPE-1:0]                          fix_valid;
  fix_t [N_PIPE-1:0]                          fix_head;
  logic [N_PIPE-1:0]                          fix_go;
  logic [N_PIPE-1:0][$clog2(FIX_DEPTH+1)-1:0] fix_count;

  for (genvar p = 0; p < N_PIPE; p++) begin : g_fix
    assign fix_push[p] = c2_valid_q[p] && c2_ctx_q[p].fix_en && ((c2_ce[p] | c2_ue[p]) != '0);
    assign fix_in[p] = '{
            way: c2_ctx_q[p].way,
            row: row_of(c2_ctx_q[p].set, c2_ctx_q[p].beat),
            data: c2_data[p],
            poison: c2_poison[p]
        };

    shn_fifo #(
        .T    (fix_t),
        .DEPTH(FIX_DEPTH)
    ) u_fix_q (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(fix_push[p]),
        .push_data_i (fix_in[p]),
        .push_ready_o(fix_push_ready[p]),
        .pop_valid_o (fix_valid[p]),
        .pop_data_o  (fix_head[p]),
        .pop_ready_i (fix_go[p]),
        .count_o     (fix_count[p])
    );

    `SHN_ASSERT(a_fix_no_overflow, fix_push[p] |-> fix_push_ready[p], clk_i, rst_ni)
  end

  // Hit data out buffer
  logic                                    out_buf_push;
  out_ent_t                                out_buf_in;
  logic                                    out_buf_ready;
  logic                                    out_buf_valid;
  out_ent_t                                out_buf_head;
  logic                                    out_buf_pop;
  logic      [$clog2(OUT_BUF_DEPTH+1)-1:0] out_buf_count;
  done_ent_t                               done_out_q;

  assign out_buf_push = c2_valid_q[P_OUT];

  always_comb begin
    out_buf_in.flit.qos       = c2_ctx_q[P_OUT].qos;
    out_buf_in.flit.tgt_id    = c2_ctx_q[P_OUT].tgt_id;
    out_buf_in.flit.src_id    = node_id_i;
    out_buf_in.flit.txn_id    = c2_ctx_q[P_OUT].txn_id;
    out_buf_in.flit.home_nid  = node_id_i;
    out_buf_in.flit.opcode    = DAT_COMP_DATA;
    out_buf_in.flit.resp_err  = (|c2_ue[P_OUT]) ? ERR_DERR : c2_ctx_q[P_OUT].resp_err;
    out_buf_in.flit.resp      = c2_ctx_q[P_OUT].resp;
    out_buf_in.flit.fwd_state = '0;
    out_buf_in.flit.dbid      = TXN_W'(c2_ctx_q[P_OUT].trk);
    out_buf_in.flit.data_id   = c2_ctx_q[P_OUT].beat;
    out_buf_in.flit.be        = '1;
    out_buf_in.flit.data      = c2_data[P_OUT];
    out_buf_in.flit.poison    = c2_poison[P_OUT];
    out_buf_in.last           = c2_ctx_q[P_OUT].last;
    out_buf_in.trk            = c2_ctx_q[P_OUT].trk;
    out_buf_in.way            = c2_ctx_q[P_OUT].way;
    out_buf_in.line_poison    = c2_line_poison[P_OUT];
  end

  shn_fifo #(
      .T    (out_ent_t),
      .DEPTH(OUT_BUF_DEPTH)
  ) u_out_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_buf_push),
      .push_data_i (out_buf_in),
      .push_ready_o(out_buf_ready),
      .pop_valid_o (out_buf_valid),
      .pop_data_o  (out_buf_head),
      .pop_ready_i (out_buf_pop),
      .count_o     (out_buf_count)
  );

  // The last beat waits while its done slot is still taken
  assign dat_valid_o = out_buf_valid && !(out_buf_head.last && done_out_q.valid);
  assign dat_flit_o  = out_buf_head.flit;
  assign out_buf_pop = dat_valid_o && dat_ready_i;

  // Line-buffer write buffer
  logic                                    lbw_push;
  lbw_ent_t                                lbw_in;
  logic                                    lbw_ready;
  logic                                    lbw_valid;
  lbw_ent_t                                lbw_head;
  logic                                    lbw_pop;
  logic      [$clog2(LBW_BUF_DEPTH+1)-1:0] lbw_count;
  done_ent_t                               done_lbw_q;

  assign lbw_push = c2_valid_q[P_LB] && (c2_ctx_q[P_LB].dest == DEST_LB);

  always_comb begin
    lbw_in.wr.lb       = c2_ctx_q[P_LB].lb;
    lbw_in.wr.beat     = c2_ctx_q[P_LB].beat;
    lbw_in.wr.merge    = 1'b0;
    lbw_in.wr.be       = '1;
    lbw_in.wr.data     = c2_data[P_LB];
    lbw_in.wr.poison   = c2_poison[P_LB];
    lbw_in.wr.err      = (|c2_ue[P_LB]) ? ERR_DERR : ERR_OK;
    lbw_in.last        = c2_ctx_q[P_LB].last;
    lbw_in.trk         = c2_ctx_q[P_LB].trk;
    lbw_in.op          = c2_ctx_q[P_LB].op;
    lbw_in.seq         = c2_ctx_q[P_LB].seq;
    lbw_in.way         = c2_ctx_q[P_LB].way;
    lbw_in.line_poison = c2_line_poison[P_LB];
  end

  shn_fifo #(
      .T    (lbw_ent_t),
      .DEPTH(LBW_BUF_DEPTH)
  ) u_lbw_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lbw_push),
      .push_data_i (lbw_in),
      .push_ready_o(lbw_ready),
      .pop_valid_o (lbw_valid),
      .pop_data_o  (lbw_head),
      .pop_ready_i (lbw_pop),
      .count_o     (lbw_count)
  );

  // A victim beat waits until the swap has read the line-buffer beat it replaces
  logic swap_gate;

  assign lb_wr_valid_o = lbw_valid && !(lbw_head.last && done_lbw_q.valid) && !swap_gate;
  assign lb_wr_o       = lbw_head.wr;
  assign lbw_pop       = lb_wr_valid_o && lb_wr_ready_i;

  // Line-buffer data registered for a way write; it never waits
  typedef struct packed {
    logic             valid;
    logic [WAY_W-1:0] way;
    logic [ROW_W-1:0] row;
    logic             last;
    logic [TRK_W-1:0] trk;
    shn_da_op_e       op;
  } lb_read_t;

  lb_read_t                      lbrd_q;
  lb_read_t                      ws_q;
  logic     [        DATA_W-1:0] ws_data_q;
  logic     [WORDS_PER_BEAT-1:0] ws_poison_q;

  // Line-buffer engine
  logic                          scr_step_valid;
  logic     [     SLC_SET_W-1:0] scr_step_set;
  logic     [      SLC_WAYS-1:0] scr_step_ways;
  logic                          scr_step_ready;
  logic                          scr_step_done;
  logic                          scr_busy;

  typedef enum logic [1:0] {
    LBE_IDLE,
    LBE_CMD,
    LBE_SCRUB,
    LBE_DRAIN
  } lbe_state_e;

  lbe_state_e                  lbe_state_q;
  // The CompData header fields of a command are not needed by this engine
  /* verilator lint_off UNUSEDSIGNAL */
  shn_da_cmd_t                 lbe_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          1:0] rd_cnt_q;
  logic        [          1:0] lr_cnt_q;
  logic        [          1:0] swap_seq_q;
  logic                        scr_beat_q;
  logic        [ SLC_WAYS-1:0] lbe_ways_q;
  logic        [SLC_SET_W-1:0] lbe_set_q;
  logic        [    WAY_W-1:0] scr_way;
  logic                        need_rd;
  logic                        need_lr;
  logic                        cmd_finish;

  logic                        l_rd;
  logic        [    WAY_W-1:0] l_way;
  logic                        l_beat;
  logic                        l_go;
  logic                        lr_go;
  logic                        lb_credit_ok;

  always_comb begin
    scr_way = '0;
    for (int w = SLC_WAYS - 1; w >= 0; w--) begin
      if (lbe_ways_q[w]) begin
        scr_way = WAY_W'(w);
      end
    end
  end

  assign lb_credit_ok = (32'(lbw_count) + 32'(pipe_inflight[P_LB])) < LBW_BUF_DEPTH;
  assign need_rd = lbe_cmd_q.op inside {DA_READ_LB, DA_SWAP_LB};
  assign need_lr = lbe_cmd_q.op inside {DA_WRITE_LB, DA_SWAP_LB};

  // Way reads of a command; a swap reads each victim beat before its line-buffer beat
  always_comb begin
    l_rd   = 1'b0;
    l_way  = lbe_cmd_q.way;
    l_beat = rd_cnt_q[0];
    unique case (lbe_state_q)
      LBE_CMD: l_rd = need_rd && (rd_cnt_q != 2'd2) && lb_credit_ok;
      LBE_SCRUB: begin
        l_rd   = (32'(fix_count[P_LB]) + 32'(pipe_inflight[P_LB])) < FIX_DEPTH;
        l_way  = scr_way;
        l_beat = scr_beat_q;
      end
      default: ;
    endcase
  end

  // Line-buffer reads: a swap of the main engine or a write of the write engine, never both
  logic              main_lr_valid;
  logic              we_lr_valid;
  logic              we_lr_go;
  logic              we_active_q;
  // The CompData header fields of a command are not needed here either
  /* verilator lint_off UNUSEDSIGNAL */
  shn_da_cmd_t       we_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [1:0] we_cnt_q;

  assign main_lr_valid = (lbe_state_q == LBE_CMD) && need_lr && (lr_cnt_q != 2'd2)
                       && ((lbe_cmd_q.op != DA_SWAP_LB) || (lr_cnt_q < rd_cnt_q));
  assign we_lr_valid = we_active_q && (we_cnt_q != 2'd2);
  assign lb_rd_valid_o = main_lr_valid || we_lr_valid;
  assign lb_rd_o = we_lr_valid ?
      '{lb: we_cmd_q.lb, beat: we_cnt_q[0]}
      : '{lb: lbe_cmd_q.lb, beat: lr_cnt_q[0]};
  assign lr_go = main_lr_valid && lb_rd_ready_i;
  assign we_lr_go = we_lr_valid && lb_rd_ready_i;

  // Way arbitration: line-buffer write, fix-ups, line-buffer engine, then hit reads
  logic [SLC_WAYS-1:0] taken_ws;
  logic [SLC_WAYS-1:0] taken_fix;
  logic                o_want;
  logic                o_go;
  logic                o_beat_q;
  logic                out_credit_ok;

  always_comb begin
    taken_ws = '0;
    if (ws_q.valid) begin
      taken_ws[ws_q.way] = 1'b1;
    end
    taken_fix = taken_ws;
    for (int unsigned p = 0; p < N_PIPE; p++) begin
      fix_go[p] = fix_valid[p] && !taken_fix[fix_head[p].way];
      if (fix_go[p]) begin
        taken_fix[fix_head[p].way] = 1'b1;
      end
    end
  end

  assign l_go = l_rd && !taken_fix[l_way];

  assign out_credit_ok = (32'(out_buf_count) + 32'(pipe_inflight[P_OUT])) < OUT_BUF_DEPTH
                       && (32'(fix_count[P_OUT]) + 32'(pipe_inflight[P_OUT])) < FIX_DEPTH;
  // An idle hit path reads the way in the cycle the command arrives; the command still enters
  // the queue, where its second beat finds it
  assign o_direct = !out_q_valid && out_q_push && out_q_ready;
  assign o_head = o_direct ? cmd_i : out_q_head;
  assign o_want = (out_q_valid || o_direct) && out_credit_ok;
  assign o_go = o_want && !taken_fix[o_head.way] && !(l_go && (l_way == o_head.way));
  assign out_q_pop = o_go && o_beat_q;

  // Read issue
  always_comb begin
    iss_fire[P_OUT]         = o_go;
    iss_ctx[P_OUT].dest     = DEST_OUT;
    iss_ctx[P_OUT].fix_en   = 1'b1;
    iss_ctx[P_OUT].seq      = '0;
    iss_ctx[P_OUT].last     = o_beat_q;
    iss_ctx[P_OUT].trk      = o_head.trk;
    iss_ctx[P_OUT].op       = o_head.op;
    iss_ctx[P_OUT].set      = o_head.set;
    iss_ctx[P_OUT].way      = o_head.way;
    iss_ctx[P_OUT].beat     = o_beat_q;
    iss_ctx[P_OUT].lb       = o_head.lb;
    iss_ctx[P_OUT].line     = o_head.line;
    iss_ctx[P_OUT].tgt_id   = o_head.tgt_id;
    iss_ctx[P_OUT].txn_id   = o_head.txn_id;
    iss_ctx[P_OUT].qos      = o_head.qos;
    iss_ctx[P_OUT].resp     = o_head.resp;
    iss_ctx[P_OUT].resp_err = o_head.resp_err;

    iss_fire[P_LB]          = l_go;
    iss_ctx[P_LB]           = '0;
    iss_ctx[P_LB].trk       = lbe_cmd_q.trk;
    iss_ctx[P_LB].op        = lbe_cmd_q.op;
    iss_ctx[P_LB].lb        = lbe_cmd_q.lb;
    iss_ctx[P_LB].line      = lbe_cmd_q.line;
    iss_ctx[P_LB].seq       = swap_seq_q;
    iss_ctx[P_LB].beat      = l_beat;
    iss_ctx[P_LB].last      = l_beat;
    iss_ctx[P_LB].way       = l_way;
    if (lbe_state_q == LBE_SCRUB) begin
      iss_ctx[P_LB].dest   = DEST_SCRUB;
      iss_ctx[P_LB].fix_en = 1'b1;
      iss_ctx[P_LB].op     = DA_SCRUB;
      iss_ctx[P_LB].set    = lbe_set_q;
    end else begin
      iss_ctx[P_LB].dest   = DEST_LB;
      // A swap overwrites the row it reads, so nothing is written back
      iss_ctx[P_LB].fix_en = (lbe_cmd_q.op == DA_READ_LB);
      iss_ctx[P_LB].set    = lbe_cmd_q.set;
    end
  end

  assign swap_gate = (lbe_state_q == LBE_CMD) && (lbe_cmd_q.op == DA_SWAP_LB)
                  && (lbw_head.op == DA_SWAP_LB) && (lbw_head.seq == swap_seq_q)
                  && (lr_cnt_q <= 2'(lbw_head.wr.beat));

  // Engine state
  logic lbe_take_scrub;
  logic lbe_take_cmd;
  logic lbe_drained;
  logic [1:0] rd_cnt_next;
  logic [1:0] lr_cnt_next;

  // A fill or swap starts only after every fix-up has reached its row. A swap and a write share
  // the line-buffer read port, so a swap waits for a running write, and when both could start the
  // one that waited last goes first.
  logic main_free;
  logic swap_next;
  logic we_free;
  logic we_finish;
  logic we_next;
  logic we_take;
  logic swap_turn_q;

  assign main_free = (lbe_state_q == LBE_IDLE) || ((lbe_state_q == LBE_CMD) && cmd_finish);
  assign swap_next = main_free && !scr_step_valid && lb_q_valid && (lb_q_head.op == DA_SWAP_LB)
                   && (fix_valid == '0) && !(we_active_q && !we_finish);
  assign we_finish = we_active_q && ((we_cnt_q + 2'(we_lr_go)) == 2'd2);
  assign we_free = !we_active_q || we_finish;
  assign we_next = we_free && wr_q_valid && (fix_valid == '0)
                 && !((lbe_state_q == LBE_CMD) && (lbe_cmd_q.op == DA_SWAP_LB) && !cmd_finish);
  assign we_take = we_next && !(swap_next && swap_turn_q);
  assign wr_q_pop = we_take;

  assign lbe_take_scrub = (lbe_state_q == LBE_IDLE) && scr_step_valid;
  // The next command follows the last step of the current one without a gap
  assign lbe_take_cmd   = main_free && !scr_step_valid && lb_q_valid
                       && ((lb_q_head.op == DA_READ_LB) || (swap_next && !we_take));
  assign lb_q_pop = lbe_take_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_turn_q <= 1'b0;
      we_active_q <= 1'b0;
      we_cnt_q    <= '0;
      we_cmd_q    <= '0;
    end else begin
      if (swap_next && we_next) begin
        swap_turn_q <= !we_take;
      end
      if (we_take) begin
        we_active_q <= 1'b1;
        we_cnt_q    <= '0;
        we_cmd_q    <= wr_q_head;
      end else if (we_finish) begin
        we_active_q <= 1'b0;
        we_cnt_q    <= '0;
      end else begin
        we_cnt_q <= we_cnt_q + 2'(we_lr_go);
      end
    end
  end
  assign scr_step_ready = lbe_take_scrub;
  assign lbe_drained = (pipe_inflight[P_LB] == '0) && !fix_valid[P_LB];
  assign scr_step_done = (lbe_state_q == LBE_DRAIN) && lbe_drained;
  assign rd_cnt_next = rd_cnt_q + 2'(l_go);
  assign lr_cnt_next = lr_cnt_q + 2'(lr_go);
  assign cmd_finish = (!need_rd || (rd_cnt_next == 2'd2)) && (!need_lr || (lr_cnt_next == 2'd2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbe_state_q <= LBE_IDLE;
      rd_cnt_q    <= '0;
      lr_cnt_q    <= '0;
      swap_seq_q  <= '0;
      scr_beat_q  <= 1'b0;
      lbe_ways_q  <= '0;
      lbe_set_q   <= '0;
      lbe_cmd_q   <= '0;
      o_beat_q    <= 1'b0;
    end else begin
      if (o_go) begin
        o_beat_q <= !o_beat_q;
      end
      unique case (lbe_state_q)
        LBE_IDLE: begin
          rd_cnt_q   <= '0;
          lr_cnt_q   <= '0;
          scr_beat_q <= 1'b0;
          if (lbe_take_scrub) begin
            lbe_state_q <= LBE_SCRUB;
            lbe_ways_q  <= scr_step_ways;
            lbe_set_q   <= scr_step_set;
          end else if (lbe_take_cmd) begin
            lbe_state_q <= LBE_CMD;
            lbe_cmd_q   <= lb_q_head;
            if (lb_q_head.op == DA_SWAP_LB) begin
              swap_seq_q <= swap_seq_q + 1'b1;
            end
          end
        end
        LBE_CMD: begin
          rd_cnt_q <= rd_cnt_next;
          lr_cnt_q <= lr_cnt_next;
          if (lbe_take_cmd) begin
            rd_cnt_q  <= '0;
            lr_cnt_q  <= '0;
            lbe_cmd_q <= lb_q_head;
            if (lb_q_head.op == DA_SWAP_LB) begin
              swap_seq_q <= swap_seq_q + 1'b1;
            end
          end else if (cmd_finish) begin
            lbe_state_q <= LBE_IDLE;
          end
        end
        LBE_SCRUB: begin
          if (l_go) begin
            scr_beat_q <= !scr_beat_q;
            if (scr_beat_q) begin
              lbe_ways_q[scr_way] <= 1'b0;
              if ((lbe_ways_q & ~(SLC_WAYS'(1) << scr_way)) == '0) begin
                lbe_state_q <= LBE_DRAIN;
              end
            end
          end
        end
        LBE_DRAIN: begin
          if (lbe_drained) begin
            lbe_state_q <= LBE_IDLE;
          end
        end
        default: lbe_state_q <= LBE_IDLE;
      endcase
    end
  end

  // Line-buffer read returns one cycle later, then writes its way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbrd_q <= '0;
      ws_q   <= '0;
    end else begin
      lbrd_q.valid <= lr_go || we_lr_go;
      if (we_lr_go) begin
        lbrd_q.way  <= we_cmd_q.way;
        lbrd_q.row  <= row_of(we_cmd_q.set, we_cnt_q[0]);
        lbrd_q.last <= we_cnt_q[0];
        lbrd_q.trk  <= we_cmd_q.trk;
        lbrd_q.op   <= we_cmd_q.op;
      end else if (lr_go) begin
        lbrd_q.way  <= lbe_cmd_q.way;
        lbrd_q.row  <= row_of(lbe_cmd_q.set, lr_cnt_q[0]);
        lbrd_q.last <= lr_cnt_q[0];
        lbrd_q.trk  <= lbe_cmd_q.trk;
        lbrd_q.op   <= lbe_cmd_q.op;
      end
      ws_q <= lbrd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lbrd_q.valid) begin
      ws_data_q   <= lb_rd_data_i.data;
      ws_poison_q <= lb_rd_data_i.poison;
    end
  end

  // RAM ports
  ram_row_t              ws_row;
  ram_row_t [N_PIPE-1:0] fix_row;

  assign ws_row = encode_row(ws_data_q, ws_poison_q);
  for (genvar p = 0; p < N_PIPE; p++) begin : g_fix_row
    assign fix_row[p] = encode_row(fix_head[p].data, fix_head[p].poison);
  end

  always_comb begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      way_req[w]   = 1'b0;
      way_we[w]    = 1'b0;
      way_addr[w]  = '0;
      way_wdata[w] = ws_row;
      if (ws_q.valid && (ws_q.way == WAY_W'(w))) begin
        way_req[w]  = 1'b1;
        way_we[w]   = 1'b1;
        way_addr[w] = ws_q.row;
      end else if (fix_go[0] && (fix_head[0].way == WAY_W'(w))) begin
        way_req[w]   = 1'b1;
        way_we[w]    = 1'b1;
        way_addr[w]  = fix_head[0].row;
        way_wdata[w] = fix_row[0];
      end else if (fix_go[1] && (fix_head[1].way == WAY_W'(w))) begin
        way_req[w]   = 1'b1;
        way_we[w]    = 1'b1;
        way_addr[w]  = fix_head[1].row;
        way_wdata[w] = fix_row[1];
      end else if (iss_fire[P_LB] && (l_way == WAY_W'(w))) begin
        way_req[w]  = 1'b1;
        way_addr[w] = row_of(iss_ctx[P_LB].set, l_beat);
      end else if (o_go && (o_head.way == WAY_W'(w))) begin
        way_req[w]  = 1'b1;
        way_addr[w] = row_of(o_head.set, o_beat_q);
      end
    end
  end

  // Completions
  done_ent_t done_ws;
  done_ent_t done_ws_q;

  always_comb begin
    done_ws = '0;
    if (ws_q.valid && ws_q.last && (ws_q.op == DA_WRITE_LB)) begin
      done_ws.valid = 1'b1;
      done_ws.trk   = ws_q.trk;
      done_ws.op    = ws_q.op;
      done_ws.way   = ws_q.way;
    end
  end

  logic emit_ws;
  logic emit_lbw;
  logic emit_out;

  assign emit_ws  = done_ws_q.valid;
  assign emit_lbw = !emit_ws && done_lbw_q.valid;
  assign emit_out = !emit_ws && !emit_lbw && done_out_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ws_q    <= '0;
      done_lbw_q   <= '0;
      done_out_q   <= '0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_ws_q <= done_ws;
      if (emit_lbw) begin
        done_lbw_q.valid <= 1'b0;
      end
      if (lbw_pop && lbw_head.last) begin
        done_lbw_q <= '{
            valid: 1'b1,
            trk: lbw_head.trk,
            op: lbw_head.op,
            way: lbw_head.way,
            poison: lbw_head.line_poison
        };
      end
      if (emit_out) begin
        done_out_q.valid <= 1'b0;
      end
      if (out_buf_pop && out_buf_head.last) begin
        done_out_q <= '{
            valid: 1'b1,
            trk: out_buf_head.trk,
            op: DA_READ_OUT,
            way: out_buf_head.way,
            poison: out_buf_head.line_poison
        };
      end
      done_valid_o <= emit_ws || emit_lbw || emit_out;
      if (emit_ws) begin
        done_o <= '{trk: done_ws_q.trk, op: done_ws_q.op, poison: done_ws_q.poison};
      end else if (emit_lbw) begin
        done_o <= '{trk: done_lbw_q.trk, op: done_lbw_q.op, poison: done_lbw_q.poison};
      end else if (emit_out) begin
        done_o <= '{trk: done_out_q.trk, op: done_out_q.op, poison: done_out_q.poison};
      end
    end
  end

  // Way groups with work queued or in flight
  logic [N_WAYGRP-1:0][GRP_CNT_W-1:0] grp_cnt_q;
  logic [   WAY_W-1:0]                emit_way;

  always_comb begin
    emit_way = done_out_q.way;
    if (emit_ws) begin
      emit_way = done_ws_q.way;
    end else if (emit_lbw) begin
      emit_way = done_lbw_q.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_cnt_q <= '0;
    end else begin
      for (int unsigned g = 0; g < N_WAYGRP; g++) begin
        grp_cnt_q[g] <=
            grp_cnt_q[g] + GRP_CNT_W'(cmd_valid_i && cmd_ready_o && grp_of(cmd_i.way) [g]) -
            GRP_CNT_W'((emit_ws || emit_lbw || emit_out) && grp_of(emit_way) [g]);
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < N_WAYGRP; g++) begin
      // A pending fix-up may touch any group until it drains. A scrub step holds every group from
      // its ask on, because the ways it will touch are only known once the pipeline answers.
      grp_pending_o[g] = (grp_cnt_q[g] != '0) || (fix_valid != '0) || scr_busy
                       || (way_req_q[g*WAYS_PER_GRP+:WAYS_PER_GRP] != '0);
    end
  end

  // Error records, the hit pipeline first
  logic         [N_PIPE-1:0] rec_ce;
  logic         [N_PIPE-1:0] rec_ue;
  shn_err_rec_t [N_PIPE-1:0] rec_ce_info;
  shn_err_rec_t [N_PIPE-1:0] rec_ue_info;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic shn_err_rec_t make_rec(input rd_ctx_t ctx,
                                            input logic [WORDS_PER_BEAT-1:0] mask,
                                            input logic [WORDS_PER_BEAT-1:0][SEC_CHECK_W-1:0] syn);
    shn_err_rec_t rec;
    logic [WORD_IDX_W-1:0] word;
    word = '0;
    for (int w = WORDS_PER_BEAT - 1; w >= 0; w--) begin
      if (mask[w]) begin
        word = WORD_IDX_W'(w);
      end
    end
    // Scrub records carry the set and way in place of the line address
    if (ctx.dest == DEST_SCRUB) begin
      rec.addr = PA_W'({ctx.set, ctx.way, ctx.beat, word, 3'b000});
    end else begin
      rec.addr = {ctx.line, ctx.beat, word, 3'b000};
    end
    rec.info = syn[word];
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < N_PIPE; p++) begin : g_rec
    assign rec_ce[p] = c2_valid_q[p] && (c2_ce[p] != '0);
    assign rec_ue[p] = c2_valid_q[p] && (c2_ue[p] != '0);
    assign rec_ce_info[p] = make_rec(c2_ctx_q[p], c2_ce[p], c2_syn_q[p]);
    assign rec_ue_info[p] = make_rec(c2_ctx_q[p], c2_ue[p], c2_syn_q[p]);
  end

  shn_slc_data_err u_ce_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rec_ce),
      .rec_i  (rec_ce_info),
      .valid_o(ce_valid_o),
      .rec_o  (ce_rec_o)
  );

  shn_slc_data_err u_ue_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rec_ue),
      .rec_i  (rec_ue_info),
      .valid_o(ue_valid_o),
      .rec_o  (ue_rec_o)
  );

  assign evt_ce_o = ce_valid_o;
  assign evt_ue_o = ue_valid_o;

  // Scrubber
  logic [N_WAYGRP-1:0] grp_on;

  for (genvar g = 0; g < N_WAYGRP; g++) begin : g_grp_on
    assign grp_on[g] = (grp_pwr_i[g] == PWR_ON);
  end

  shn_scrubber u_scrubber (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .step_due_i       (scrub_due_i),
      .grp_on_i         (grp_on),
      .scrub_valid_o    (scrub_valid_o),
      .scrub_set_o      (scrub_set_o),
      .scrub_ready_i    (scrub_ready_i),
      .scrub_res_valid_i(scrub_res_valid_i),
      .scrub_res_ways_i (scrub_res_ways_i),
      .step_valid_o     (scr_step_valid),
      .step_set_o       (scr_step_set),
      .step_ways_o      (scr_step_ways),
      .step_ready_i     (scr_step_ready),
      .step_done_i      (scr_step_done),
      .active_o         (scrub_active_o),
      .busy_o           (scr_busy)
  );

  assign scrub_busy_o = scr_busy;

  assign busy_o = out_q_valid || lb_q_valid || wr_q_valid || we_active_q || (lbe_state_q != LBE_IDLE) || (pipe_inflight != '0)
               || (c2_valid_q != '0) || (fix_valid != '0) || out_buf_valid || lbw_valid
               || lbrd_q.valid || ws_q.valid || done_ws_q.valid || done_lbw_q.valid
               || done_out_q.valid || done_valid_o || ce_valid_o || ue_valid_o || scr_busy
               || (way_req_q != '0);

  // Checks
  logic [SLC_WAYS-1:0] way_rd;
  logic [SLC_WAYS-1:0] way_rd_expect;

  assign way_rd = way_req & ~way_we;

  always_comb begin
    way_rd_expect = '0;
    if (o_go) begin
      way_rd_expect[o_head.way] = 1'b1;
    end
    if (iss_fire[P_LB]) begin
      way_rd_expect[l_way] = 1'b1;
    end
  end

  // A hit reads exactly its own way, and no way is read without a command
  `SHN_ASSERT(a_rd_only_cmd_way, way_rd == way_rd_expect, clk_i, rst_ni)
  `SHN_ASSERT(a_one_way_per_pipe, $countones(way_rd) <= N_PIPE, clk_i, rst_ni)
  `SHN_ASSERT(a_hit_one_way, o_go |-> !(iss_fire[P_LB] && l_way == o_head.way), clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_lb_rd_stable, lb_rd_valid_o, lb_rd_ready_i, lb_rd_o, clk_i, rst_ni)
  `SHN_ASSERT(a_ws_never_blocked, ws_q.valid |-> way_req[ws_q.way] && way_we[ws_q.way], clk_i,
              rst_ni)
  `SHN_ASSERT(a_out_buf_room, out_buf_push |-> out_buf_ready, clk_i, rst_ni)
  `SHN_ASSERT(a_lbw_buf_room, lbw_push |-> lbw_ready, clk_i, rst_ni)
  `SHN_ASSERT(a_lbrd_accepted, lbrd_q.valid |-> $past(lb_rd_valid_o && lb_rd_ready_i), clk_i,
              rst_ni)
  `SHN_ASSERT(a_out_q_count, 32'(out_q_count) <= OUT_Q_DEPTH, clk_i, rst_ni)
  `SHN_ASSERT(a_lb_q_count, 32'(lb_q_count) <= LB_Q_DEPTH, clk_i, rst_ni)
  `SHN_ASSERT(a_wr_q_count, 32'(wr_q_count) <= LB_Q_DEPTH, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_lb_rd_one_user, main_lr_valid && we_lr_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_main_no_write, (lbe_state_q == LBE_CMD) |-> (lbe_cmd_q.op != DA_WRITE_LB), clk_i,
              rst_ni)
  // A way is only ever filled with a whole line
  `SHN_ASSERT(a_fill_whole_line, lbrd_q.valid |-> &lb_rd_data_i.be, clk_i, rst_ni)
  `SHN_ASSERT(a_no_scrub_cmd, cmd_valid_i |-> cmd_i.op != DA_SCRUB, clk_i, rst_ni)
  `SHN_ASSERT(a_done_slots, !(done_ws.valid && done_ws_q.valid), clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_dat_stable, dat_valid_o, dat_ready_i, dat_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_lb_wr_stable, lb_wr_valid_o, lb_wr_ready_i, lb_wr_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)

  // A fill never overtakes a fix-up still waiting for the same row
  for (genvar p = 0; p < N_PIPE; p++) begin : g_fix_chk
    `SHN_ASSERT_NEVER(
        a_fill_after_fix,
        ws_q.valid && fix_valid[p] && fix_head[p].way == ws_q.way && fix_head[p].row == ws_q.row,
        clk_i, rst_ni)
  end

  // A fill or swap is only ever sent to a group whose RAMs are ON
  `SHN_ASSERT(a_fill_group_on,
              cmd_valid_i && (cmd_i.op inside {DA_WRITE_LB, DA_SWAP_LB}) |-> (grp_of(cmd_i.way
              ) & ~grp_on) == '0, clk_i, rst_ni)

  for (genvar w = 0; w < SLC_WAYS; w++) begin : g_pwr_chk
    `SHN_ASSERT_NEVER(a_access_powered, way_req_q[w] && grp_pwr_i[w/WAYS_PER_GRP] != PWR_ON, clk_i,
                      rst_ni)
  end

endmodule
