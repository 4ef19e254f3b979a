// SLC data array: sixteen single-port RAMs with SECDED per 64-bit word
//
// Way w of set s is stored in RAM (w + s) mod 4 of its way group, so lines of one way number in
// neighbouring sets use different RAMs. Hits wait per RAM in the hit path and leave on their own
// read path to DAT out; line reads, swaps and scrub steps leave on the buffer path, and fills are
// written from the line buffers. Each RAM takes, in this order, a fill write, the second beat of a
// started read, a fix-up write of a corrected word, then the first beat of a buffer or hit read.
module shn_slc_data
  import shn_pkg::*;
  import shn_secded_pkg::*;
  import shn_slc_data_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic          [    NID_W-1:0] node_id_i,
    input  shn_pwr_e      [ N_WAYGRP-1:0] grp_pwr_i,
    input  logic                          cmd_valid_i,
    input  shn_da_cmd_t                   cmd_i,
    output logic                          cmd_out_ready_o,
    output logic                          cmd_read_ready_o,
    output logic                          cmd_write_ready_o,
    input  logic                          wbq_alloc_valid_i,
    input  logic          [    WBQ_W-1:0] wbq_alloc_idx_i,
    input  logic          [   LINE_W-1:0] wbq_alloc_line_i,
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

  localparam int unsigned RAM_BITS = WORDS_PER_BEAT * SEC_CODE_W;
  localparam int unsigned N_PIPE = 2;
  localparam int unsigned P_OUT = 0;
  localparam int unsigned P_LB = 1;
  localparam int unsigned GRP_CNT_W = 5;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_BEAT);
  localparam int unsigned FIX_CNT_W = $clog2(FIX_DEPTH + 1);

  // Command routing. Each queue shows its own ready, and the sender picks one by the command's
  // operation, so that no path runs from the command port to a ready port.
  logic cmd_is_out;
  logic cmd_is_write;
  logic cmd_ready;
  logic hit_ready;
  logic read_ready;
  logic write_ready;

  assign cmd_is_out   = (cmd_i.op == DA_READ_OUT);
  assign cmd_is_write = (cmd_i.op == DA_WRITE_LB);
  assign cmd_ready    = cmd_is_out ? hit_ready : (cmd_is_write ? write_ready : read_ready);

  assign cmd_out_ready_o   = hit_ready;
  assign cmd_read_ready_o  = read_ready;
  assign cmd_write_ready_o = write_ready;

  // RAMs, driven from registers. The arbitration in front of them is several levels deep and
  // each address bit fans out to every macro of its RAM, so the two do not fit in one cycle.
  logic     [SLC_RAMS-1:0]            ram_req;
  logic     [SLC_RAMS-1:0]            ram_we;
  logic     [SLC_RAMS-1:0][ROW_W-1:0] ram_addr;
  ram_row_t [SLC_RAMS-1:0]            ram_wdata;
  logic     [SLC_RAMS-1:0]            ram_req_q;
  logic     [SLC_RAMS-1:0]            ram_we_q;
  logic     [SLC_RAMS-1:0][ROW_W-1:0] ram_addr_q;
  ram_row_t [SLC_RAMS-1:0]            ram_wdata_q;
  ram_row_t [SLC_RAMS-1:0]            ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= '0;
      ram_we_q  <= '0;
    end else begin
      ram_req_q <= ram_req;
      ram_we_q  <= ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < SLC_RAMS; r++) begin
      if (ram_req[r]) begin
        ram_addr_q[r] <= ram_addr[r];
      end
      if (ram_we[r]) begin
        ram_wdata_q[r] <= ram_wdata[r];
      end
    end
  end

  for (genvar r = 0; r < SLC_RAMS; r++) begin : g_ram
    shn_ram_sp #(
        .WIDTH(RAM_BITS),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .pwr_i  (grp_pwr_i[r/WAYS_PER_GRP]),
        .req_i  (ram_req_q[r]),
        .we_i   (ram_we_q[r]),
        .addr_i (ram_addr_q[r]),
        .wdata_i(ram_wdata_q[r]),
        .rdata_o(ram_rdata[r])
    );
  end

  // Read paths: [0] hits to DAT out, [1] the line buffers and scrub
  logic    [N_PIPE-1:0]                                      iss_fire;
  rd_ctx_t [N_PIPE-1:0]                                      iss_ctx;
  logic    [N_PIPE-1:0][               1:0]                  pipe_inflight;
  logic    [N_PIPE-1:0]                                      c2_valid_q;
  rd_ctx_t [N_PIPE-1:0]                                      c2_ctx_q;
  logic    [N_PIPE-1:0][WORDS_PER_BEAT-1:0][SEC_CHECK_W-1:0] c2_syn;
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
        .iss_ram_i    (iss_ctx[p].ram),
        .iss_beat_i   (iss_ctx[p].beat),
        .iss_ctx_i    (iss_ctx[p]),
        .ram_rdata_i  (ram_rdata),
        .inflight_o   (pipe_inflight[p]),
        .valid_o      (c2_valid_q[p]),
        .ctx_o        (c2_ctx_q[p]),
        .data_o       (c2_data[p]),
        .poison_o     (c2_poison[p]),
        .ce_o         (c2_ce[p]),
        .ue_o         (c2_ue[p]),
        .syndrome_o   (c2_syn[p]),
        .line_poison_o(c2_line_poison[p])
    );
  end

  // Fix-up queues: corrected or newly poisoned words go back to their row
  logic [N_PIPE-1:0]                fix_push;
  fix_t [N_PIPE-1:0]                fix_in;
  logic [N_PIPE-1:0]                fix_push_ready;
  logic [N_PIPE-1:0]                fix_valid;
  fix_t [N_PIPE-1:0]                fix_head;
  logic [N_PIPE-1:0]                fix_go;
  logic [N_PIPE-1:0][FIX_CNT_W-1:0] fix_count;

  for (genvar p = 0; p < N_PIPE; p++) begin : g_fix
    assign fix_push[p] = c2_valid_q[p] && c2_ctx_q[p].fix_en && ((c2_ce[p] | c2_ue[p]) != '0);
    assign fix_in[p] = '{
            ram: c2_ctx_q[p].ram,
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

  // Hit path
  logic                   hit_cont;
  logic     [RAM_W-1:0]   hit_cont_ram;
  logic     [SLC_RAMS-1:0] hit_open;
  logic     [SLC_RAMS-1:0] hit_hold;
  logic     [SLC_RAMS-1:0] hit_rams;
  done_ent_t              done_out_q;
  logic                   emit_out;
  logic                   hit_busy;

  shn_slc_hit_path u_hit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .push_valid_i    (cmd_valid_i && cmd_is_out),
      .push_cmd_i      (cmd_i),
      .push_ready_o    (hit_ready),
      .ram_open_i      (hit_open),
      .hold_o          (hit_hold),
      .cont_valid_o    (hit_cont),
      .cont_ram_o      (hit_cont_ram),
      .iss_valid_o     (iss_fire[P_OUT]),
      .iss_ctx_o       (iss_ctx[P_OUT]),
      .iss_rams_o      (hit_rams),
      .inflight_i      (pipe_inflight[P_OUT]),
      .fix_count_i     (fix_count[P_OUT]),
      .rd_valid_i      (c2_valid_q[P_OUT]),
      .rd_ctx_i        (c2_ctx_q[P_OUT]),
      .rd_data_i       (c2_data[P_OUT]),
      .rd_poison_i     (c2_poison[P_OUT]),
      .rd_ue_i         (c2_ue[P_OUT]),
      .rd_line_poison_i(c2_line_poison[P_OUT]),
      .dat_valid_o     (dat_valid_o),
      .dat_flit_o      (dat_flit_o),
      .dat_ready_i     (dat_ready_i),
      .done_o          (done_out_q),
      .done_taken_i    (emit_out),
      .busy_o          (hit_busy)
  );

  // Line-buffer side
  logic                 lb_want;
  logic                 lb_cont;
  rd_ctx_t              lb_ctx;
  logic                 lb_go;
  logic                 ws_valid;
  logic     [RAM_W-1:0] ws_ram;
  logic     [ROW_W-1:0] ws_row;
  ram_row_t             ws_wdata;
  logic                 ws_next_valid;
  logic     [RAM_W-1:0] ws_next_ram;
  logic                 scr_step_valid;
  logic [SLC_SET_W-1:0] scr_step_set;
  logic [ SLC_WAYS-1:0] scr_step_ways;
  logic                 scr_step_ready;
  logic                 scr_step_done;
  logic                 scr_busy;
  done_ent_t            done_ws_q;
  done_ent_t            done_lbw_q;
  logic                 emit_ws;
  logic                 emit_lbw;
  logic                 lb_busy;

  shn_slc_lb_engine u_lb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_push_i       (cmd_valid_i && !cmd_is_out && !cmd_is_write),
      .write_push_i      (cmd_valid_i && cmd_is_write),
      .cmd_i             (cmd_i),
      .read_ready_o      (read_ready),
      .write_ready_o     (write_ready),
      .fix_pending_i     (fix_valid != '0),
      .ram_hold_i        (hit_hold),
      .wbq_alloc_valid_i (wbq_alloc_valid_i),
      .wbq_alloc_idx_i   (wbq_alloc_idx_i),
      .wbq_alloc_line_i  (wbq_alloc_line_i),
      .rd_valid_o        (lb_want),
      .rd_cont_o         (lb_cont),
      .rd_ctx_o          (lb_ctx),
      .rd_go_i           (lb_go),
      .inflight_i        (pipe_inflight[P_LB]),
      .fix_count_i       (fix_count[P_LB]),
      .path_valid_i      (c2_valid_q[P_LB]),
      .path_ctx_i        (c2_ctx_q[P_LB]),
      .path_data_i       (c2_data[P_LB]),
      .path_poison_i     (c2_poison[P_LB]),
      .path_ue_i         (c2_ue[P_LB]),
      .path_line_poison_i(c2_line_poison[P_LB]),
      .ws_valid_o        (ws_valid),
      .ws_ram_o          (ws_ram),
      .ws_row_o          (ws_row),
      .ws_wdata_o        (ws_wdata),
      .ws_next_valid_o   (ws_next_valid),
      .ws_next_ram_o     (ws_next_ram),
      .lb_wr_valid_o     (lb_wr_valid_o),
      .lb_wr_o           (lb_wr_o),
      .lb_wr_ready_i     (lb_wr_ready_i),
      .lb_rd_valid_o     (lb_rd_valid_o),
      .lb_rd_o           (lb_rd_o),
      .lb_rd_ready_i     (lb_rd_ready_i),
      .lb_rd_data_i      (lb_rd_data_i),
      .step_valid_i      (scr_step_valid),
      .step_set_i        (scr_step_set),
      .step_ways_i       (scr_step_ways),
      .step_ready_o      (scr_step_ready),
      .step_done_o       (scr_step_done),
      .done_ws_o         (done_ws_q),
      .done_ws_taken_i   (emit_ws),
      .done_lbw_o        (done_lbw_q),
      .done_lbw_taken_i  (emit_lbw),
      .busy_o            (lb_busy)
  );

  assign iss_fire[P_LB] = lb_go;
  assign iss_ctx[P_LB]  = lb_ctx;

  // RAM arbitration: fill write, second beats, fix-ups, then first beats of buffer and hit reads.
  // A first beat also needs its RAM in the next cycle, so a RAM with a fill write due then is
  // not started.
  logic [SLC_RAMS-1:0] taken_ws;
  logic [SLC_RAMS-1:0] taken_cont;
  logic [SLC_RAMS-1:0] taken_fix;
  logic [SLC_RAMS-1:0] taken_lb;
  logic [SLC_RAMS-1:0] ws_next;
  ram_row_t [N_PIPE-1:0] fix_row;

  always_comb begin
    taken_ws = '0;
    if (ws_valid) begin
      taken_ws[ws_ram] = 1'b1;
    end
    ws_next = '0;
    if (ws_next_valid) begin
      ws_next[ws_next_ram] = 1'b1;
    end

    taken_cont = taken_ws;
    if (hit_cont) begin
      taken_cont[hit_cont_ram] = 1'b1;
    end
    if (lb_want && lb_cont) begin
      taken_cont[lb_ctx.ram] = 1'b1;
    end

    taken_fix = taken_cont;
    for (int unsigned p = 0; p < N_PIPE; p++) begin
      fix_go[p] = fix_valid[p] && !taken_fix[fix_head[p].ram];
      if (fix_go[p]) begin
        taken_fix[fix_head[p].ram] = 1'b1;
      end
    end

    lb_go = lb_want && (lb_cont || (!taken_fix[lb_ctx.ram] && !ws_next[lb_ctx.ram]));

    // Hits are kept off the RAM that the buffer path wants, whether or not it goes, to keep
    // lb_go off the hit path's timing. When it wants a RAM and does not go, that RAM is taken
    // or has a fill due, so it is closed to hits anyway.
    taken_lb = taken_fix;
    if (lb_want) begin
      taken_lb[lb_ctx.ram] = 1'b1;
    end
  end

  // RAMs open to a hit. This is taken_lb and ws_next, written without the fix-up order: a waiting
  // fix-up closes its RAM whether it goes now or its RAM is already taken, and the buffer path's
  // second beat is already counted in its wanted RAM. The late buffer-path request then passes
  // one OR on its way to the hit path.
  logic [SLC_RAMS-1:0] hit_closed;

  always_comb begin
    hit_closed = taken_ws | ws_next;
    if (hit_cont) begin
      hit_closed[hit_cont_ram] = 1'b1;
    end
    for (int unsigned p = 0; p < N_PIPE; p++) begin
      if (fix_valid[p]) begin
        hit_closed[fix_head[p].ram] = 1'b1;
      end
    end
    if (lb_want) begin
      hit_closed[lb_ctx.ram] = 1'b1;
    end
  end

  assign hit_open = ~hit_closed;

  for (genvar p = 0; p < N_PIPE; p++) begin : g_fix_row
    assign fix_row[p] = encode_row(fix_head[p].data, fix_head[p].poison);
  end

  always_comb begin
    for (int unsigned r = 0; r < SLC_RAMS; r++) begin
      ram_req[r]   = 1'b0;
      ram_we[r]    = 1'b0;
      ram_addr[r]  = '0;
      ram_wdata[r] = ws_wdata;
      if (taken_ws[r]) begin
        ram_req[r]  = 1'b1;
        ram_we[r]   = 1'b1;
        ram_addr[r] = ws_row;
      end else if (fix_go[0] && (fix_head[0].ram == RAM_W'(r))) begin
        ram_req[r]   = 1'b1;
        ram_we[r]    = 1'b1;
        ram_addr[r]  = fix_head[0].row;
        ram_wdata[r] = fix_row[0];
      end else if (fix_go[1] && (fix_head[1].ram == RAM_W'(r))) begin
        ram_req[r]   = 1'b1;
        ram_we[r]    = 1'b1;
        ram_addr[r]  = fix_head[1].row;
        ram_wdata[r] = fix_row[1];
      end else if (lb_go && (lb_ctx.ram == RAM_W'(r))) begin
        ram_req[r]  = 1'b1;
        ram_addr[r] = row_of(lb_ctx.set, lb_ctx.beat);
      end else if (hit_rams[r]) begin
        ram_req[r]  = 1'b1;
        ram_addr[r] = row_of(iss_ctx[P_OUT].set, iss_ctx[P_OUT].beat);
      end
    end
  end

  // Completions, fills first
  assign emit_ws  = done_ws_q.valid;
  assign emit_lbw = !emit_ws && done_lbw_q.valid;
  assign emit_out = !emit_ws && !emit_lbw && done_out_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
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
            grp_cnt_q[g] + GRP_CNT_W'(cmd_valid_i && cmd_ready && grp_of(cmd_i.way) [g]) -
            GRP_CNT_W'((emit_ws || emit_lbw || emit_out) && grp_of(emit_way) [g]);
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < N_WAYGRP; g++) begin
      // A pending fix-up may touch any group until it drains. A scrub step holds every group from
      // its ask on, because the ways it will touch are only known once the pipeline answers.
      grp_pending_o[g] = (grp_cnt_q[g] != '0) || (fix_valid != '0) || scr_busy
                       || (ram_req_q[g*WAYS_PER_GRP+:WAYS_PER_GRP] != '0);
    end
  end

  // Error records, the hit path first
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
    assign rec_ce_info[p] = make_rec(c2_ctx_q[p], c2_ce[p], c2_syn[p]);
    assign rec_ue_info[p] = make_rec(c2_ctx_q[p], c2_ue[p], c2_syn[p]);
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

  assign busy_o = hit_busy || lb_busy || (pipe_inflight != '0) || (c2_valid_q != '0)
               || (fix_valid != '0) || done_valid_o || ce_valid_o || ue_valid_o || scr_busy
               || (ram_req_q != '0);

  // Checks
  logic [SLC_RAMS-1:0] ram_rd;
  logic [SLC_RAMS-1:0] ram_rd_expect;

  assign ram_rd = ram_req & ~ram_we;

  always_comb begin
    ram_rd_expect = '0;
    if (iss_fire[P_OUT]) begin
      ram_rd_expect[iss_ctx[P_OUT].ram] = 1'b1;
    end
    if (lb_go) begin
      ram_rd_expect[lb_ctx.ram] = 1'b1;
    end
  end

  // A hit reads exactly its own RAM, no RAM is read without a command, and the two read paths
  // never read one RAM in the same cycle
  `SHN_ASSERT(a_rd_only_cmd_ram, ram_rd == ram_rd_expect, clk_i, rst_ni)
  `SHN_ASSERT(a_one_ram_per_path, $countones(ram_rd) <= N_PIPE, clk_i, rst_ni)
  `SHN_ASSERT(a_paths_apart, iss_fire[P_OUT] |-> !(lb_go && lb_ctx.ram == iss_ctx[P_OUT].ram),
              clk_i, rst_ni)
  `SHN_ASSERT(a_rotation, iss_fire[P_OUT] |-> iss_ctx[P_OUT].ram == ram_of(iss_ctx[P_OUT].set,
              iss_ctx[P_OUT].way), clk_i, rst_ni)
  `SHN_ASSERT(a_ws_never_blocked, ws_valid |-> ram_req[ws_ram] && ram_we[ws_ram], clk_i, rst_ni)
  `SHN_ASSERT(a_hit_second_beat, hit_cont |-> ram_req[hit_cont_ram] && !ram_we[hit_cont_ram],
              clk_i, rst_ni)
  `SHN_ASSERT(a_hit_open, hit_open == (~taken_lb & ~ws_next), clk_i, rst_ni)
  `SHN_ASSERT(a_no_scrub_cmd, cmd_valid_i |-> cmd_i.op != DA_SCRUB, clk_i, rst_ni)
  `SHN_ASSERT(a_done_out_last, emit_out |-> !emit_ws && !emit_lbw, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_cmd_stable, cmd_valid_i, cmd_ready, cmd_i, clk_i, rst_ni)

  // A fill never overtakes a fix-up still waiting for the same row
  for (genvar p = 0; p < N_PIPE; p++) begin : g_fix_chk
    `SHN_ASSERT_NEVER(
        a_fill_after_fix,
        ws_valid && fix_valid[p] && fix_head[p].ram == ws_ram && fix_head[p].row == ws_row,
        clk_i, rst_ni)
  end

  // A fill or swap is only ever sent to a group whose RAMs are ON
  `SHN_ASSERT(a_fill_group_on,
              cmd_valid_i && (cmd_i.op inside {DA_WRITE_LB, DA_SWAP_LB}) |-> (grp_of(cmd_i.way
              ) & ~grp_on) == '0, clk_i, rst_ni)

  for (genvar r = 0; r < SLC_RAMS; r++) begin : g_pwr_chk
    `SHN_ASSERT_NEVER(a_access_powered, ram_req_q[r] && grp_pwr_i[r/WAYS_PER_GRP] != PWR_ON, clk_i,
                      rst_ni)
  end

endmodule
