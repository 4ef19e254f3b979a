// Line-buffer side of the SLC data array: line reads, swaps, fills and scrub steps
//
// The main engine runs line reads (DA_READ_LB), swaps and scrub steps one at a time on the buffer
// read path, and the write engine copies line buffers into the RAMs for fills. A read starts only
// with room for both beats in the fix-up queue and, unless it is a scrub read, in the line-buffer
// write buffer, and its second beat follows in the next cycle. Line-buffer data for a RAM write
// is registered once and then written ahead of every other access.
module shn_slc_lb_engine
  import shn_pkg::*;
  import shn_slc_data_pkg::*;
#(
    localparam int unsigned FIX_CNT_W = $clog2(FIX_DEPTH + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                read_push_i,
    input  logic                                write_push_i,
    input  shn_da_cmd_t                         cmd_i,
    output logic                                read_ready_o,
    output logic                                write_ready_o,
    input  logic                                fix_pending_i,
    // RAMs held for a hit that has waited its limit
    input  logic          [     SLC_RAMS-1:0]   ram_hold_i,
    // Write-back queue allocations, for the line of a victim read. Only the tag bits are kept.
    input  logic                                wbq_alloc_valid_i,
    input  logic          [        WBQ_W-1:0]   wbq_alloc_idx_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [       LINE_W-1:0]   wbq_alloc_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Buffer path reads
    output logic                                rd_valid_o,
    output logic                                rd_cont_o,
    output rd_ctx_t                             rd_ctx_o,
    input  logic                                rd_go_i,
    input  logic          [              1:0]   inflight_i,
    input  logic          [    FIX_CNT_W-1:0]   fix_count_i,
    input  logic                                path_valid_i,
    // The read context also carries the CompData header of a hit
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_ctx_t                             path_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [       DATA_W-1:0]   path_data_i,
    input  logic          [WORDS_PER_BEAT-1:0]  path_poison_i,
    input  logic          [WORDS_PER_BEAT-1:0]  path_ue_i,
    input  logic                                path_line_poison_i,
    // RAM writes, and the one due in the next cycle
    output logic                                ws_valid_o,
    output logic          [        RAM_W-1:0]   ws_ram_o,
    output logic          [        ROW_W-1:0]   ws_row_o,
    output ram_row_t                            ws_wdata_o,
    output logic                                ws_next_valid_o,
    output logic          [        RAM_W-1:0]   ws_next_ram_o,
    // Line buffers
    output logic                                lb_wr_valid_o,
    output shn_lb_wr_t                          lb_wr_o,
    input  logic                                lb_wr_ready_i,
    output logic                                lb_rd_valid_o,
    output shn_lb_rd_t                          lb_rd_o,
    input  logic                                lb_rd_ready_i,
    // Byte enables only feed a check
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_lb_data_t                        lb_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Scrub steps
    input  logic                                step_valid_i,
    input  logic          [    SLC_SET_W-1:0]   step_set_i,
    input  logic          [     SLC_WAYS-1:0]   step_ways_i,
    output logic                                step_ready_o,
    output logic                                step_done_o,
    // Completions
    output done_ent_t                           done_ws_o,
    input  logic                                done_ws_taken_i,
    output done_ent_t                           done_lbw_o,
    input  logic                                done_lbw_taken_i,
    output logic                                busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned LB_Q_DEPTH = 8;
  localparam int unsigned LBW_BUF_DEPTH = 6;
  localparam int unsigned LB_Q_CNT_W = $clog2(LB_Q_DEPTH + 1);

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
    logic [RAM_W-1:0] ram;
    logic [WAY_W-1:0] way;
    logic [ROW_W-1:0] row;
    logic             last;
    logic [TRK_W-1:0] trk;
    shn_da_op_e       op;
  } lb_read_t;

  typedef enum logic [1:0] {
    LBE_IDLE,
    LBE_CMD,
    LBE_SCRUB,
    LBE_DRAIN
  } lbe_state_e;

  // Command queues
  logic                   lb_q_valid;
  shn_da_cmd_t            lb_q_head;
  logic                   lb_q_pop;
  logic [LB_Q_CNT_W-1:0]  lb_q_count;
  logic                   wr_q_valid;
  shn_da_cmd_t            wr_q_head;
  logic                   wr_q_pop;
  logic [LB_Q_CNT_W-1:0]  wr_q_count;

  // Input register. Line reads, swaps and fills are registered once before their queue, because
  // a command can follow a DAT-in flit through a tracker and the arbiter in one cycle, and
  // written straight into a queue entry it missed the clock. The register is the tail of the
  // queue it goes to: it counts as one more entry in that queue's ready, so it always drains in
  // the next cycle, and with the queue empty the engine takes the command straight from it. The
  // engines therefore start each command in the same cycle as they would without the register.
  logic        in_valid_q;
  logic        in_write_q;
  shn_da_cmd_t in_cmd_q;
  logic        in_take;
  logic        in_read;
  logic        in_fill;
  logic        lb_q_ready;
  logic        wr_q_ready;
  logic        lb_fifo_valid;
  shn_da_cmd_t lb_fifo_head;
  logic        wr_fifo_valid;
  shn_da_cmd_t wr_fifo_head;

  assign read_ready_o  = (32'(lb_q_count) + 32'(in_valid_q && !in_write_q)) < LB_Q_DEPTH;
  assign write_ready_o = (32'(wr_q_count) + 32'(in_valid_q && in_write_q)) < LB_Q_DEPTH;
  assign in_take = (read_push_i && read_ready_o) || (write_push_i && write_ready_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_write_q <= 1'b0;
    end else begin
      in_valid_q <= in_take;
      in_write_q <= write_push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      in_cmd_q <= cmd_i;
    end
  end

  assign in_read = in_valid_q && !in_write_q;
  assign in_fill = in_valid_q && in_write_q;

  // Queue heads, the input register standing in for an empty queue
  assign lb_q_valid = lb_fifo_valid || in_read;
  assign lb_q_head  = lb_fifo_valid ? lb_fifo_head : in_cmd_q;
  assign wr_q_valid = wr_fifo_valid || in_fill;
  assign wr_q_head  = wr_fifo_valid ? wr_fifo_head : in_cmd_q;

  shn_fifo #(
      .T    (shn_da_cmd_t),
      .DEPTH(LB_Q_DEPTH)
  ) u_lb_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_read && !(lb_q_pop && !lb_fifo_valid)),
      .push_data_i (in_cmd_q),
      .push_ready_o(lb_q_ready),
      .pop_valid_o (lb_fifo_valid),
      .pop_data_o  (lb_fifo_head),
      .pop_ready_i (lb_q_pop && lb_fifo_valid),
      .count_o     (lb_q_count)
  );

  // Fills never wait behind old-line reads. Commands of different trackers never share a line,
  // because each tracker locks the ways it uses, so the queues need no order between them.
  shn_fifo #(
      .T    (shn_da_cmd_t),
      .DEPTH(LB_Q_DEPTH)
  ) u_wr_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_fill && !(wr_q_pop && !wr_fifo_valid)),
      .push_data_i (in_cmd_q),
      .push_ready_o(wr_q_ready),
      .pop_valid_o (wr_fifo_valid),
      .pop_data_o  (wr_fifo_head),
      .pop_ready_i (wr_q_pop && wr_fifo_valid),
      .count_o     (wr_q_count)
  );

  // Victim tags by write-back queue entry. A victim read's command carries the tracker's own
  // line, so the line of its error record is rebuilt here from the set and the tag that the
  // pipeline gave the queue entry. Entries are written on this unit's clock, which the power
  // controller keeps running while the pipeline is busy, so no allocation is missed. The top
  // checks this on the free-running clock.
  logic        [N_WBQ-1:0][SLC_TAG_W-1:0] wbq_tag_q;
  shn_da_cmd_t                            lb_q_next;

  always_ff @(posedge clk_i) begin
    if (wbq_alloc_valid_i) begin
      wbq_tag_q[wbq_alloc_idx_i] <= shn_slc_tag(wbq_alloc_line_i);
    end
  end

  always_comb begin
    lb_q_next = lb_q_head;
    if (lb_q_head.victim) begin
      lb_q_next.line = shn_slc_line(lb_q_head.set, wbq_tag_q[lb_q_head.wbq_idx]);
    end
  end

  // Line-buffer write buffer
  logic                                   lbw_push;
  lbw_ent_t                               lbw_in;
  logic                                   lbw_ready;
  logic                                   lbw_valid;
  lbw_ent_t                               lbw_head;
  logic                                   lbw_pop;
  logic     [$clog2(LBW_BUF_DEPTH+1)-1:0] lbw_count;
  done_ent_t                              done_lbw_q;

  assign lbw_push = path_valid_i && (path_ctx_i.dest == DEST_LB);

  always_comb begin
    lbw_in.wr.lb       = path_ctx_i.lb;
    lbw_in.wr.beat     = path_ctx_i.beat;
    lbw_in.wr.merge    = 1'b0;
    lbw_in.wr.be       = '1;
    lbw_in.wr.data     = path_data_i;
    lbw_in.wr.poison   = path_poison_i;
    lbw_in.wr.err      = (|path_ue_i) ? ERR_DERR : ERR_OK;
    lbw_in.last        = path_ctx_i.last;
    lbw_in.trk         = path_ctx_i.trk;
    lbw_in.op          = path_ctx_i.op;
    lbw_in.seq         = path_ctx_i.seq;
    lbw_in.way         = path_ctx_i.way;
    lbw_in.line_poison = path_line_poison_i;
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

  // Main engine
  lb_read_t                    lbrd_q;
  lb_read_t                    ws_q;
  logic     [      DATA_W-1:0] ws_data_q;
  logic     [WORDS_PER_BEAT-1:0] ws_poison_q;

  lbe_state_e                  lbe_state_q;
  // The CompData header fields of a command are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  shn_da_cmd_t                 lbe_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          1:0] rd_cnt_q;
  logic        [          1:0] lr_cnt_q;
  logic        [          1:0] swap_seq_q;
  logic                        scr_beat_q;
  logic        [ SLC_WAYS-1:0] lbe_ways_q;
  logic        [SLC_SET_W-1:0] lbe_set_q;
  logic        [    RAM_W-1:0] lbe_ram_q;
  logic        [    WAY_W-1:0] scr_way;
  logic        [    WAY_W-1:0] step_way;
  logic        [    WAY_W-1:0] scr_next_way;
  logic        [ SLC_WAYS-1:0] scr_ways_left;
  logic                        need_rd;
  logic                        need_lr;
  logic                        cmd_finish;
  logic                        l_rd;
  logic                        l_cont;
  logic        [    WAY_W-1:0] l_way;
  logic        [SLC_SET_W-1:0] l_set;
  logic                        l_beat;
  logic                        l_go;
  logic                        lr_go;

  function automatic logic [WAY_W-1:0] first_way(input logic [SLC_WAYS-1:0] ways);
    first_way = '0;
    for (int w = SLC_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        first_way = WAY_W'(w);
      end
    end
  endfunction

  assign scr_way       = first_way(lbe_ways_q);
  assign step_way      = first_way(step_ways_i);
  assign scr_ways_left = lbe_ways_q & ~(SLC_WAYS'(1) << scr_way);
  assign scr_next_way  = first_way(scr_ways_left);

  assign need_rd = lbe_cmd_q.op inside {DA_READ_LB, DA_SWAP_LB};
  assign need_lr = lbe_cmd_q.op inside {DA_WRITE_LB, DA_SWAP_LB};

  // RAM reads of a command; a swap reads each victim beat before its line-buffer beat
  always_comb begin
    l_rd   = 1'b0;
    l_cont = 1'b0;
    l_way  = lbe_cmd_q.way;
    l_set  = lbe_cmd_q.set;
    l_beat = rd_cnt_q[0];
    unique case (lbe_state_q)
      LBE_CMD: begin
        l_cont = need_rd && (rd_cnt_q == 2'd1);
        l_rd   = l_cont || (need_rd && (rd_cnt_q == 2'd0) && !ram_hold_i[lbe_ram_q]
                 && (32'(lbw_count) + 32'(inflight_i) + 2 <= LBW_BUF_DEPTH)
                 && (32'(fix_count_i) + 32'(inflight_i) + 2 <= FIX_DEPTH));
      end
      LBE_SCRUB: begin
        l_way  = scr_way;
        l_set  = lbe_set_q;
        l_beat = scr_beat_q;
        l_cont = scr_beat_q;
        l_rd   = l_cont || (!ram_hold_i[lbe_ram_q]
                 && (32'(fix_count_i) + 32'(inflight_i) + 2 <= FIX_DEPTH));
      end
      default: ;
    endcase
  end

  assign rd_valid_o = l_rd;
  assign rd_cont_o  = l_cont;
  assign l_go       = l_rd && rd_go_i;

  always_comb begin
    rd_ctx_o      = '0;
    rd_ctx_o.trk  = lbe_cmd_q.trk;
    rd_ctx_o.op   = lbe_cmd_q.op;
    rd_ctx_o.lb   = lbe_cmd_q.lb;
    rd_ctx_o.line = lbe_cmd_q.line;
    rd_ctx_o.seq  = swap_seq_q;
    rd_ctx_o.beat = l_beat;
    rd_ctx_o.last = l_beat;
    rd_ctx_o.set  = l_set;
    rd_ctx_o.way  = l_way;
    // Taken from a register set with the way, because the hit path's choice waits on it
    rd_ctx_o.ram  = lbe_ram_q;
    if (lbe_state_q == LBE_SCRUB) begin
      rd_ctx_o.dest   = DEST_SCRUB;
      rd_ctx_o.fix_en = 1'b1;
      rd_ctx_o.op     = DA_SCRUB;
    end else begin
      rd_ctx_o.dest = DEST_LB;
      // Only a line that stays in place gets its corrected words back. A swap writes the new
      // line over the row it reads, and a line that leaves may be refilled by then.
      rd_ctx_o.fix_en = (lbe_cmd_q.op == DA_READ_LB) && !lbe_cmd_q.line_leaves;
    end
  end

  // Line-buffer reads: a swap of the main engine or a fill of the write engine, never both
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

  assign swap_gate = (lbe_state_q == LBE_CMD) && (lbe_cmd_q.op == DA_SWAP_LB)
                  && (lbw_head.op == DA_SWAP_LB) && (lbw_head.seq == swap_seq_q)
                  && (lr_cnt_q <= 2'(lbw_head.wr.beat));

  // Engine choice
  logic       lbe_take_scrub;
  logic       lbe_take_cmd;
  logic       lbe_drained;
  logic [1:0] rd_cnt_next;
  logic [1:0] lr_cnt_next;
  logic       scrubbing;

  // A fill or swap starts only after every fix-up has reached its row, and never during a scrub
  // step, whose reads and write-backs must not be split. A swap and a fill share the line-buffer
  // read port, so a swap waits for a running fill, and when both could start the one that waited
  // last goes first.
  logic main_free;
  logic swap_next;
  logic we_free;
  logic we_finish;
  logic we_next;
  logic we_take;
  logic swap_turn_q;

  assign scrubbing = (lbe_state_q == LBE_SCRUB) || (lbe_state_q == LBE_DRAIN);
  assign main_free = (lbe_state_q == LBE_IDLE) || ((lbe_state_q == LBE_CMD) && cmd_finish);
  assign swap_next = main_free && !step_valid_i && lb_q_valid && (lb_q_head.op == DA_SWAP_LB)
                   && !fix_pending_i && !(we_active_q && !we_finish);
  assign we_finish = we_active_q && ((we_cnt_q + 2'(we_lr_go)) == 2'd2);
  assign we_free = !we_active_q || we_finish;
  assign we_next = we_free && wr_q_valid && !fix_pending_i && !scrubbing
                 && !ram_hold_i[ram_of(wr_q_head.set, wr_q_head.way)]
                 && !((lbe_state_q == LBE_CMD) && (lbe_cmd_q.op == DA_SWAP_LB) && !cmd_finish);
  assign we_take = we_next && !(swap_next && swap_turn_q);
  assign wr_q_pop = we_take;

  assign lbe_take_scrub = (lbe_state_q == LBE_IDLE) && step_valid_i;
  // The next command follows the last step of the current one without a gap
  assign lbe_take_cmd = main_free && !step_valid_i && lb_q_valid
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

  assign step_ready_o = lbe_take_scrub;
  assign lbe_drained = (inflight_i == '0) && (fix_count_i == '0);
  assign step_done_o = (lbe_state_q == LBE_DRAIN) && lbe_drained;
  assign rd_cnt_next = rd_cnt_q + 2'(l_go);
  assign lr_cnt_next = lr_cnt_q + 2'(lr_go);

  // The reads are done once the second beat is under way, because a second beat always goes in
  // its cycle (a_second_beat_goes). We count it from rd_cnt_q rather than rd_cnt_next, which keeps
  // the RAM arbitration and the hit path's hold out of the queue pops behind cmd_finish.
  assign cmd_finish = (!need_rd || (rd_cnt_q != 2'd0)) && (!need_lr || (lr_cnt_next == 2'd2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbe_state_q <= LBE_IDLE;
      rd_cnt_q    <= '0;
      lr_cnt_q    <= '0;
      swap_seq_q  <= '0;
      scr_beat_q  <= 1'b0;
      lbe_ways_q  <= '0;
      lbe_set_q   <= '0;
      lbe_ram_q   <= '0;
      lbe_cmd_q   <= '0;
    end else begin
      unique case (lbe_state_q)
        LBE_IDLE: begin
          rd_cnt_q   <= '0;
          lr_cnt_q   <= '0;
          scr_beat_q <= 1'b0;
          if (lbe_take_scrub) begin
            lbe_state_q <= LBE_SCRUB;
            lbe_ways_q  <= step_ways_i;
            lbe_set_q   <= step_set_i;
            lbe_ram_q   <= ram_of(step_set_i, step_way);
          end else if (lbe_take_cmd) begin
            lbe_state_q <= LBE_CMD;
            lbe_cmd_q   <= lb_q_next;
            lbe_ram_q   <= ram_of(lb_q_head.set, lb_q_head.way);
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
            lbe_cmd_q <= lb_q_next;
            lbe_ram_q <= ram_of(lb_q_head.set, lb_q_head.way);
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
              lbe_ways_q <= scr_ways_left;
              lbe_ram_q  <= ram_of(lbe_set_q, scr_next_way);
              if (scr_ways_left == '0) begin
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

  // Line-buffer read returns one cycle later, then writes its RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbrd_q <= '0;
      ws_q   <= '0;
    end else begin
      lbrd_q.valid <= lr_go || we_lr_go;
      if (we_lr_go) begin
        lbrd_q.ram  <= ram_of(we_cmd_q.set, we_cmd_q.way);
        lbrd_q.way  <= we_cmd_q.way;
        lbrd_q.row  <= row_of(we_cmd_q.set, we_cnt_q[0]);
        lbrd_q.last <= we_cnt_q[0];
        lbrd_q.trk  <= we_cmd_q.trk;
        lbrd_q.op   <= we_cmd_q.op;
      end else if (lr_go) begin
        lbrd_q.ram  <= ram_of(lbe_cmd_q.set, lbe_cmd_q.way);
        lbrd_q.way  <= lbe_cmd_q.way;
        lbrd_q.row  <= row_of(lbe_cmd_q.set, lr_cnt_q[0]);
        lbrd_q.last <= lr_cnt_q[0];
        lbrd_q.trk  <= lbe_cmd_q.trk;
        lbrd_q.op   <= lbe_cmd_q.op;
      end
      ws_q <= lbrd_q;
    end
  end

  // A beat that memory answered NDERR never got data. It goes in as zero in poisoned words, so that
  // the line never passes it on as good data.
  always_ff @(posedge clk_i) begin
    if (lbrd_q.valid && (lb_rd_data_i.err == ERR_NDERR)) begin
      ws_data_q   <= '0;
      ws_poison_q <= '1;
    end else if (lbrd_q.valid) begin
      ws_data_q   <= lb_rd_data_i.data;
      ws_poison_q <= lb_rd_data_i.poison;
    end
  end

  assign ws_valid_o      = ws_q.valid;
  assign ws_ram_o        = ws_q.ram;
  assign ws_row_o        = ws_q.row;
  assign ws_wdata_o      = encode_row(ws_data_q, ws_poison_q);
  assign ws_next_valid_o = lbrd_q.valid;
  assign ws_next_ram_o   = lbrd_q.ram;

  // Completions
  done_ent_t done_ws_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ws_q  <= '0;
      done_lbw_q <= '0;
    end else begin
      done_ws_q <= '0;
      if (ws_q.valid && ws_q.last && (ws_q.op == DA_WRITE_LB)) begin
        done_ws_q <= '{valid: 1'b1, trk: ws_q.trk, op: ws_q.op, way: ws_q.way, poison: 1'b0};
      end
      if (done_lbw_taken_i) begin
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
    end
  end

  assign done_ws_o  = done_ws_q;
  assign done_lbw_o = done_lbw_q;

  assign busy_o = in_valid_q || lb_q_valid || wr_q_valid || we_active_q || (lbe_state_q != LBE_IDLE)
               || lbw_valid || lbrd_q.valid || ws_q.valid || done_ws_q.valid || done_lbw_q.valid;

  // Checks
  `SHN_ASSERT(a_lbw_buf_room, lbw_push |-> lbw_ready, clk_i, rst_ni)
  `SHN_ASSERT(a_lbrd_accepted, lbrd_q.valid |-> $past(lb_rd_valid_o && lb_rd_ready_i), clk_i,
              rst_ni)
  `SHN_ASSERT(a_in_drains, in_valid_q |-> (in_write_q ? wr_q_ready : lb_q_ready), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_in_one_queue, read_push_i && write_push_i, clk_i, rst_ni)
  `SHN_ASSERT(a_lb_q_count, 32'(lb_q_count) <= LB_Q_DEPTH, clk_i, rst_ni)
  `SHN_ASSERT(a_wr_q_count, 32'(wr_q_count) <= LB_Q_DEPTH, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_lb_rd_one_user, main_lr_valid && we_lr_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_main_no_write, (lbe_state_q == LBE_CMD) |-> (lbe_cmd_q.op != DA_WRITE_LB), clk_i,
              rst_ni)
  // A RAM is only ever filled with a whole line
  `SHN_ASSERT(a_fill_whole_line, lbrd_q.valid |-> &lb_rd_data_i.be, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_lb_rd_stable, lb_rd_valid_o, lb_rd_ready_i, lb_rd_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_lb_wr_stable, lb_wr_valid_o, lb_wr_ready_i, lb_wr_o, clk_i, rst_ni)
  `SHN_ASSERT(a_read_ram, l_rd |-> lbe_ram_q == ram_of(l_set, l_way), clk_i, rst_ni)
  // The second beat of a read follows its first in the next cycle
  `SHN_ASSERT(a_second_beat_next, l_go && !l_beat |=> l_rd && l_cont, clk_i, rst_ni)
  `SHN_ASSERT(a_second_beat_goes, l_cont |-> rd_go_i, clk_i, rst_ni)
  `SHN_ASSERT(a_done_ws_free, done_ws_q.valid |-> done_ws_taken_i, clk_i, rst_ni)
  `SHN_ASSERT(a_done_lbw_taken, done_lbw_taken_i |-> done_lbw_q.valid, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_fill_in_scrub, we_take && scrubbing, clk_i, rst_ni)

endmodule
