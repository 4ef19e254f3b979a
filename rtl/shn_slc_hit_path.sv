// Hit path of the SLC data array: per-RAM waiting, both beats of a line, CompData to DAT out
//
// Hit commands wait in a small pool, and each cycle the oldest one whose RAM is open starts, so a
// hit to an idle RAM passes hits that wait for a busy one while hits to one RAM keep their order.
// A started hit reads beat 0 and then beat 1 of its RAM in the next cycle, which the array keeps
// free for it. A hit starts only with room for both beats in the output buffer and in the fix-up
// queue, so the read path never stalls and one line at a time uses it.
module shn_slc_hit_path
  import shn_pkg::*;
  import shn_slc_data_pkg::*;
#(
    parameter int unsigned HIT_SLOTS = 16,
    parameter int unsigned HIT_WAIT_MAX = 32,
    localparam int unsigned FIX_CNT_W = $clog2(FIX_DEPTH + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic          [         NID_W-1:0]     node_id_i,
    input  logic                                   push_valid_i,
    input  shn_da_cmd_t                            push_cmd_i,
    output logic                                   push_ready_o,
    input  logic          [      SLC_RAMS-1:0]     ram_open_i,
    output logic          [      SLC_RAMS-1:0]     hold_o,
    output logic                                   cont_valid_o,
    output logic          [         RAM_W-1:0]     cont_ram_o,
    output logic                                   iss_valid_o,
    output rd_ctx_t                                iss_ctx_o,
    output logic          [      SLC_RAMS-1:0]     iss_rams_o,
    input  logic          [               1:0]     inflight_i,
    input  logic          [     FIX_CNT_W-1:0]     fix_count_i,
    input  logic                                   rd_valid_i,
    // The read context also carries the fields of the buffer path
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_ctx_t                                rd_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [        DATA_W-1:0]     rd_data_i,
    input  logic          [WORDS_PER_BEAT-1:0]     rd_poison_i,
    input  logic          [WORDS_PER_BEAT-1:0]     rd_ue_i,
    input  logic                                   rd_line_poison_i,
    output logic                                   dat_valid_o,
    output shn_dat_flit_t                          dat_flit_o,
    input  logic                                   dat_ready_i,
    output done_ent_t                              done_o,
    input  logic                                   done_taken_i,
    output logic                                   busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned OUT_BUF_DEPTH = 6;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned SLOT_W = $clog2(HIT_SLOTS);

  typedef struct packed {
    shn_dat_flit_t    flit;
    logic             last;
    logic [TRK_W-1:0] trk;
    logic [WAY_W-1:0] way;
    logic             line_poison;
  } out_ent_t;

  // Waiting hits
  logic        [  SLC_RAMS-1:0]           due_q;
  logic        [  SLC_RAMS-1:0]           hold;
  logic        [HIT_SLOTS-1:0]            slot_valid_q;
  shn_da_cmd_t [HIT_SLOTS-1:0]            slot_cmd_q;
  logic        [HIT_SLOTS-1:0][RAM_W-1:0] slot_ram_q;
  logic        [HIT_SLOTS-1:0]            slot_enter;
  logic        [HIT_SLOTS-1:0]            slot_free;
  logic        [HIT_SLOTS-1:0]            slot_eligible;
  logic        [HIT_SLOTS-1:0]            slot_pick;
  logic        [  SLOT_W-1:0]             free_slot;
  logic                                   any_free;
  logic        [   RAM_W-1:0]             push_ram;
  logic                                   can_start;
  logic                                   direct;
  logic                                   slot_start;
  logic        [ SLC_RAMS-1:0]            direct_open;
  logic                                   start;
  shn_da_cmd_t                            pick_cmd;
  logic        [   RAM_W-1:0]             pick_ram;

  assign push_ram = ram_of(push_cmd_i.set, push_cmd_i.way);

  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int s = HIT_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_slot = SLOT_W'(s);
        any_free  = 1'b1;
      end
    end
  end

  assign push_ready_o = any_free;

  // Start of a line: the path is free and has room for both beats
  logic                                out_buf_ready;
  logic [$clog2(OUT_BUF_DEPTH+1)-1:0] out_buf_count;
  logic                                cont_q;
  shn_da_cmd_t                         cont_cmd_q;
  logic [RAM_W-1:0]                    cont_ram_q;

  assign can_start = !cont_q
                   && (32'(out_buf_count) + 32'(inflight_i) + 2 <= OUT_BUF_DEPTH)
                   && (32'(fix_count_i) + 32'(inflight_i) + 2 <= FIX_DEPTH);

  // RAMs a waiting hit may start on, and for each slot the RAMs that hold an older waiting hit
  logic [ SLC_RAMS-1:0]                           ram_start_ok;
  logic [HIT_SLOTS-1:0][ SLC_RAMS-1:0]            slot_ram_hot;
  logic [HIT_SLOTS-1:0][HIT_SLOTS-1:0]            slot_older;
  logic [HIT_SLOTS-1:0][ SLC_RAMS-1:0]            older_rams;
  logic [HIT_SLOTS-1:0]                           age_pick;

  // A start needs room for a line, and with room a due RAM is held, so the due flags stand in
  // for the hold here and keep the room's counts off this path
  assign ram_start_ok = ram_open_i & ((due_q == '0) ? '1 : due_q);

  always_comb begin
    for (int unsigned i = 0; i < HIT_SLOTS; i++) begin
      slot_ram_hot[i] = SLC_RAMS'(1) << slot_ram_q[i];
    end
    for (int unsigned i = 0; i < HIT_SLOTS; i++) begin
      older_rams[i] = '0;
      for (int unsigned j = 0; j < HIT_SLOTS; j++) begin
        if (j != i && slot_valid_q[j] && slot_older[j][i]) begin
          older_rams[i] = older_rams[i] | slot_ram_hot[j];
        end
      end
    end
  end

  // The oldest eligible hit starts. The age order is read from registers ahead of the RAMs'
  // state, so the late open RAMs only pass two AND-OR levels: a slot is picked when its own RAM
  // is open and no RAM with an older waiting hit is.
  for (genvar s = 0; s < HIT_SLOTS; s++) begin : g_slot
    assign slot_eligible[s] = slot_valid_q[s] && can_start
                            && ((slot_ram_hot[s] & ram_start_ok) != '0);
    assign slot_pick[s] = slot_eligible[s] && ((older_rams[s] & ram_start_ok) == '0);
  end

  // The free slot takes the command and enters the age order in every cycle, whether or not a
  // hit arrives or goes straight to its RAM. Only its valid bit waits for the command, so the
  // command's late arrival does not reach the age order and the slot registers. An invalid slot's
  // age does not matter, and it enters again when it is taken.
  assign slot_free = any_free ? (HIT_SLOTS'(1) << free_slot) : '0;

  shn_age_matrix #(
      .N(HIT_SLOTS)
  ) u_age (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enter_i (slot_free),
      .req_i   (slot_eligible),
      .oldest_o(age_pick),
      .older_o (slot_older)
  );

  // A new hit goes straight to its RAM when no waiting hit can start. The RAMs open to it are
  // known before the command arrives, so the command only indexes them.
  assign slot_start = (slot_eligible != '0);
  assign direct_open = ram_open_i & {SLC_RAMS{can_start && !slot_start && (due_q == '0)}};
  assign direct = push_valid_i && any_free && direct_open[push_ram];
  assign start = direct || slot_start;

  always_comb begin
    pick_cmd = '0;
    pick_ram = '0;
    for (int unsigned s = 0; s < HIT_SLOTS; s++) begin
      if (slot_pick[s]) begin
        pick_cmd = pick_cmd | slot_cmd_q[s];
        pick_ram = pick_ram | slot_ram_q[s];
      end
    end
    if (!slot_start) begin
      pick_cmd = push_cmd_i;
      pick_ram = push_ram;
    end
  end

  assign slot_enter = (push_valid_i && !direct) ? slot_free : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      cont_q       <= 1'b0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~slot_pick) | slot_enter;
      cont_q       <= start;
    end
  end

  // The continuation registers load in every cycle, because they are read only in the cycle
  // after a start. This keeps the late start off their enables.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < HIT_SLOTS; s++) begin
      if (slot_free[s]) begin
        slot_cmd_q[s] <= push_cmd_i;
        slot_ram_q[s] <= push_ram;
      end
    end
    cont_cmd_q <= pick_cmd;
    cont_ram_q <= pick_ram;
  end

  assign cont_valid_o = cont_q;
  assign cont_ram_o   = cont_ram_q;

  // Wait limit. Each RAM counts the cycles in which a hit for it waits, from the last start of a
  // hit on it. At the limit the RAM is due, and a due RAM is held in every cycle with room for a
  // line: the buffer path starts no new read and no fill on it until the hit starts. A hit
  // without room for its line is waiting on DAT out, not on its RAM, so it holds nothing. While a
  // RAM is held only its hits may start, which keeps the room for the held hit until its RAM has
  // drained. The hold follows the room in the same cycle, because a hold registered from the
  // room let another RAM's hit, a fill or a line read take the room in the cycle it came back,
  // and with DAT out freeing room for one line at a time the held hit never started.
  localparam int unsigned WAIT_W = $clog2(HIT_WAIT_MAX + 1);

  logic [SLC_RAMS-1:0]             ram_waiting;
  logic [SLC_RAMS-1:0]             ram_started;
  logic [SLC_RAMS-1:0][WAIT_W-1:0] wait_cnt_q;
  logic                            line_room;

  always_comb begin
    ram_waiting = '0;
    for (int unsigned s = 0; s < HIT_SLOTS; s++) begin
      if (slot_valid_q[s]) begin
        ram_waiting[slot_ram_q[s]] = 1'b1;
      end
    end
    ram_started = '0;
    if (cont_q) begin
      ram_started[cont_ram_q] = 1'b1;
    end
  end

  assign line_room = (32'(out_buf_count) + 32'(inflight_i) + 2 <= OUT_BUF_DEPTH)
                   && (32'(fix_count_i) + 32'(inflight_i) + 2 <= FIX_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cnt_q <= '0;
      due_q      <= '0;
    end else begin
      for (int unsigned r = 0; r < SLC_RAMS; r++) begin
        if (!ram_waiting[r] || ram_started[r]) begin
          wait_cnt_q[r] <= '0;
        end else if (32'(wait_cnt_q[r]) != HIT_WAIT_MAX) begin
          wait_cnt_q[r] <= wait_cnt_q[r] + 1'b1;
        end
        due_q[r] <= ram_waiting[r] && !ram_started[r] && (32'(wait_cnt_q[r]) == HIT_WAIT_MAX);
      end
    end
  end

  assign hold = line_room ? due_q : '0;
  assign hold_o = hold;

  // Beat reads
  // A hit has no line buffer
  /* verilator lint_off UNUSEDSIGNAL */
  shn_da_cmd_t     beat_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RAM_W-1:0] beat_ram;

  assign beat_cmd = cont_q ? cont_cmd_q : pick_cmd;
  assign beat_ram = cont_q ? cont_ram_q : pick_ram;
  assign iss_valid_o = cont_q || start;

  // RAM of the beat read, decoded per RAM so that a direct hit's RAM select does not wait for
  // the direct decision
  always_comb begin
    iss_rams_o = '0;
    if (cont_q) begin
      iss_rams_o[cont_ram_q] = 1'b1;
    end else if (slot_start) begin
      iss_rams_o[pick_ram] = 1'b1;
    end else if (push_valid_i && any_free) begin
      iss_rams_o = direct_open & (SLC_RAMS'(1) << push_ram);
    end
  end

  always_comb begin
    iss_ctx_o          = '0;
    iss_ctx_o.dest     = DEST_OUT;
    iss_ctx_o.fix_en   = 1'b1;
    iss_ctx_o.last     = cont_q;
    iss_ctx_o.beat     = cont_q;
    iss_ctx_o.trk      = beat_cmd.trk;
    iss_ctx_o.op       = beat_cmd.op;
    iss_ctx_o.set      = beat_cmd.set;
    iss_ctx_o.way      = beat_cmd.way;
    iss_ctx_o.ram      = beat_ram;
    iss_ctx_o.line     = beat_cmd.line;
    iss_ctx_o.tgt_id   = beat_cmd.tgt_id;
    iss_ctx_o.txn_id   = beat_cmd.txn_id;
    iss_ctx_o.qos      = beat_cmd.qos;
    iss_ctx_o.resp     = beat_cmd.resp;
    iss_ctx_o.resp_err = beat_cmd.resp_err;
  end

  // Output buffer
  out_ent_t  out_buf_in;
  logic      out_buf_valid;
  out_ent_t  out_buf_head;
  logic      out_buf_pop;

  always_comb begin
    out_buf_in.flit.qos       = rd_ctx_i.qos;
    out_buf_in.flit.tgt_id    = rd_ctx_i.tgt_id;
    out_buf_in.flit.src_id    = node_id_i;
    out_buf_in.flit.txn_id    = rd_ctx_i.txn_id;
    out_buf_in.flit.home_nid  = node_id_i;
    out_buf_in.flit.opcode    = DAT_COMP_DATA;
    out_buf_in.flit.resp_err  = (|rd_ue_i) ? ERR_DERR : rd_ctx_i.resp_err;
    out_buf_in.flit.resp      = rd_ctx_i.resp;
    out_buf_in.flit.fwd_state = '0;
    out_buf_in.flit.dbid      = TXN_W'(rd_ctx_i.trk);
    out_buf_in.flit.data_id   = rd_ctx_i.beat;
    out_buf_in.flit.be        = '1;
    out_buf_in.flit.data      = rd_data_i;
    out_buf_in.flit.poison    = rd_poison_i;
    out_buf_in.last           = rd_ctx_i.last;
    out_buf_in.trk            = rd_ctx_i.trk;
    out_buf_in.way            = rd_ctx_i.way;
    out_buf_in.line_poison    = rd_line_poison_i;
  end

  shn_fifo #(
      .T    (out_ent_t),
      .DEPTH(OUT_BUF_DEPTH)
  ) u_out_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rd_valid_i),
      .push_data_i (out_buf_in),
      .push_ready_o(out_buf_ready),
      .pop_valid_o (out_buf_valid),
      .pop_data_o  (out_buf_head),
      .pop_ready_i (out_buf_pop),
      .count_o     (out_buf_count)
  );

  // Dones wait in a queue of their own, so a last beat waits only when that queue is full, not
  // whenever the shared done port serves fills first
  logic      done_push;
  done_ent_t done_in;
  logic      done_ready;
  logic      done_valid;
  done_ent_t done_head;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_count;

  assign dat_valid_o = out_buf_valid && !(out_buf_head.last && !done_ready);
  assign dat_flit_o  = out_buf_head.flit;
  assign out_buf_pop = dat_valid_o && dat_ready_i;
  assign done_push   = out_buf_pop && out_buf_head.last;
  assign done_in     = '{
          valid: 1'b1,
          trk: out_buf_head.trk,
          op: DA_READ_OUT,
          way: out_buf_head.way,
          poison: out_buf_head.line_poison
      };

  shn_fifo #(
      .T    (done_ent_t),
      .DEPTH(DONE_DEPTH)
  ) u_done_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_push),
      .push_data_i (done_in),
      .push_ready_o(done_ready),
      .pop_valid_o (done_valid),
      .pop_data_o  (done_head),
      .pop_ready_i (done_taken_i),
      .count_o     (done_count)
  );

  always_comb begin
    done_o       = done_head;
    done_o.valid = done_valid;
  end

  assign busy_o = (slot_valid_q != '0) || cont_q || out_buf_valid || done_valid;

  // Checks
  `SHN_ASSERT(a_out_buf_room, rd_valid_i |-> out_buf_ready, clk_i, rst_ni)
  `SHN_ASSERT(a_done_taken_valid, done_taken_i |-> done_valid, clk_i, rst_ni)
  `SHN_ASSERT(a_done_count, 32'(done_count) <= DONE_DEPTH, clk_i, rst_ni)
  `SHN_ASSERT(a_pick_onehot, $countones(slot_pick) + 32'(direct) <= 1, clk_i, rst_ni)
  `SHN_ASSERT(a_pick_oldest, slot_pick == age_pick, clk_i, rst_ni)
  `SHN_ASSERT(a_iss_rams, iss_rams_o == (iss_valid_o ? SLC_RAMS'(1) << iss_ctx_o.ram : '0), clk_i,
              rst_ni)
  `SHN_ASSERT(a_beat_follows, cont_q |-> iss_valid_o && iss_ctx_o.beat, clk_i, rst_ni)
  `SHN_ASSERT(a_pick_ram_open, start |-> ram_open_i[pick_ram], clk_i, rst_ni)
  `SHN_ASSERT(a_hold_waits, hold != '0 |-> (hold & ~ram_waiting & ~ram_started) == '0, clk_i,
              rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_dat_stable, dat_valid_o, dat_ready_i, dat_flit_o, clk_i, rst_ni)

  // Hits to one RAM leave in arrival order
  for (genvar s = 0; s < HIT_SLOTS; s++) begin : g_order_chk
    `SHN_ASSERT_NEVER(a_direct_after_same_ram,
                      direct && slot_valid_q[s] && (slot_ram_q[s] == push_ram), clk_i, rst_ni)
  end

endmodule
