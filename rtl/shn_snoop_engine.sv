// Snoop engine: a table with one entry per tracker holds the snoop to send and
// the answers still expected. Entries with flits left share the SNP channel
// round robin, one flit a cycle through an output register. Each answer (a
// SnpResp, or both beats of a SnpRespData) closes its target, and a finished
// entry reports one summary. The response unit writes a data beat into the line
// buffer only when the engine expects it, so only headers arrive here. A stash
// offer goes to one target, whose SnpResp UD (accept) or I (decline) is reported
// as stash_accepted.
// The reported entry is picked from the table's next state into a register,
// so its summary goes out in the same cycle as if it were picked from the table.
module shn_snoop_engine
  import shn_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic          [NID_W-1:0] node_id_i,
    input  logic                      cmd_valid_i,
    // Flits and commands carry fields meant for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_snp_cmd_t              cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      cmd_ready_o,
    output logic                      done_valid_o,
    output shn_snp_done_t             done_o,
    output logic                      snp_valid_o,
    output shn_snp_flit_t             snp_flit_o,
    input  logic                      snp_ready_i,
    input  logic                      rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_rsp_flit_t             rsp_flit_i,
    input  logic                      dat_valid_i,
    input  shn_dat_flit_t             dat_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      evt_snp_o,
    output logic                      evt_dct_o,
    output logic          [N_TRK-1:0] active_o,
    output logic                      dat_ok_o,
    output logic          [      1:0] proto_err_o,
    output logic                      busy_o
);

  `include "shn_assert.svh"

  typedef logic [N_CLUSTER-1:0] cluster_vec_t;

  // What a flit needs, written once when the command is taken
  typedef struct packed {
    logic [LINE_W-1:0] line;
    shn_snp_op_e       op;
    logic [NID_W-1:0]  fwd_nid;
    logic [TXN_W-1:0]  fwd_txn_id;
    logic [QOS_W-1:0]  qos;
  } snp_info_t;

  // Summary gathered from the responses
  typedef struct packed {
    logic data;
    logic dirty;
    logic poison;
    logic fwded;
    logic err;
    logic stash_accepted;
  } snp_sum_t;

  function automatic logic is_fwd(input shn_snp_op_e op);
    return op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD};
  endfunction

  // Table
  logic          [N_TRK-1:0] active_q;
  snp_info_t                 info_q      [N_TRK];
  cluster_vec_t              unsent_q    [N_TRK];
  cluster_vec_t              waiting_q   [N_TRK];
  cluster_vec_t              half_q      [N_TRK];
  cluster_vec_t              holding_q   [N_TRK];
  snp_sum_t                  sum_q       [N_TRK];

  // Output register
  logic                      out_valid_q;
  shn_snp_flit_t             out_flit_q;
  logic          [TRK_W-1:0] out_trk_q;
  logic          [ CL_W-1:0] out_tgt_q;

  // Command intake
  logic                      cmd_take;

  assign cmd_ready_o = !active_q[cmd_i.trk];
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  // Send arbitration
  logic         [N_TRK-1:0] send_req;
  logic         [N_TRK-1:0] send_gnt;
  logic         [TRK_W-1:0] send_trk;
  logic                     send_any;
  logic                     load;
  logic         [ CL_W-1:0] send_tgt;
  snp_info_t                send_info;

  // The target sent next is always the lowest one left, so each entry's vector after its send is
  // known before arbitration. The winner's one-hot grant then picks it, which keeps the 64-way
  // multiplexer and the target encoder out of the loop back into the table.
  cluster_vec_t             unsent_rest[N_TRK];
  logic         [ CL_W-1:0] lowest_tgt [N_TRK];

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      send_req[t]    = active_q[t] && (unsent_q[t] != '0);
      unsent_rest[t] = unsent_q[t] & (unsent_q[t] - 1'b1);
    end
  end

  assign load = send_any && (!out_valid_q || snp_ready_i);

  shn_rr_arb #(
      .N(N_TRK)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (send_req),
      .advance_i  (load),
      .gnt_o      (send_gnt),
      .gnt_idx_o  (send_trk),
      .gnt_valid_o(send_any)
  );

  // Each entry's next target is encoded ahead of the grant, and the target and the snoop come
  // through an AND-OR over the one-hot grant. A multiplexer on the grant's index followed by the
  // encoder missed the clock into the output register.
  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      lowest_tgt[t] = '0;
      for (int c = N_CLUSTER - 1; c >= 0; c--) begin
        if (unsent_q[t][c]) begin
          lowest_tgt[t] = CL_W'(c);
        end
      end
    end

    send_tgt  = '0;
    send_info = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      send_tgt  = send_tgt | (send_gnt[t] ? lowest_tgt[t] : '0);
      send_info = send_info | (send_gnt[t] ? info_q[t] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (snp_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_trk_q <= send_trk;
      out_tgt_q <= send_tgt;
      out_flit_q.qos <= send_info.qos;
      out_flit_q.tgt_id <= NID_W'(send_tgt);
      out_flit_q.src_id <= node_id_i;
      out_flit_q.txn_id <= TXN_W'(send_trk);
      out_flit_q.opcode <= send_info.op;
      out_flit_q.addr <= send_info.line;
      out_flit_q.ret_to_src <= 1'b0;
      if (is_fwd(send_info.op)) begin
        out_flit_q.fwd_nid <= send_info.fwd_nid;
        out_flit_q.fwd_txn_id <= send_info.fwd_txn_id;
      end else begin
        out_flit_q.fwd_nid <= '0;
        out_flit_q.fwd_txn_id <= '0;
      end
    end
  end

  assign snp_valid_o = out_valid_q;
  assign snp_flit_o  = out_flit_q;
  assign evt_snp_o   = out_valid_q && snp_ready_i;
  assign evt_dct_o   = evt_snp_o && is_fwd(out_flit_q.opcode);

  // Response checks
  logic [TRK_W-1:0] rsp_trk;
  logic [ CL_W-1:0] rsp_src;
  logic             rsp_known;
  logic             rsp_ok;
  logic [TRK_W-1:0] dat_trk;
  logic [ CL_W-1:0] dat_src;
  logic             dat_known;
  logic             dat_ok;
  logic             dat_last;

  assign rsp_trk = rsp_flit_i.txn_id[TRK_W-1:0];
  assign rsp_src = rsp_flit_i.src_id[CL_W-1:0];
  assign dat_trk = dat_flit_i.txn_id[TRK_W-1:0];
  assign dat_src = dat_flit_i.src_id[CL_W-1:0];

  // A target still queued or in the output register has not been snooped yet
  logic rsp_expected;
  logic dat_expected;

  assign rsp_expected = active_q[rsp_trk] && waiting_q[rsp_trk][rsp_src] && !unsent_q[rsp_trk][rsp_src]
                      && !(out_valid_q && (out_trk_q == rsp_trk) && (out_tgt_q == rsp_src));
  assign dat_expected = active_q[dat_trk] && waiting_q[dat_trk][dat_src] && !unsent_q[dat_trk][dat_src]
                      && !(out_valid_q && (out_trk_q == dat_trk) && (out_tgt_q == dat_src));

  // A stash target answers SnpResp in UD or I and nothing else
  logic rsp_is_stash;
  logic rsp_fits_op;
  logic dat_is_stash;

  assign rsp_is_stash = (info_q[rsp_trk].op == SNP_STASH);
  assign rsp_fits_op = !rsp_is_stash || ((rsp_flit_i.opcode == RSP_SNP_RESP)
                                         && (rsp_flit_i.resp.state inside {ST_I, ST_UD}));
  assign dat_is_stash = (info_q[dat_trk].op == SNP_STASH);

  assign rsp_known = (rsp_flit_i.txn_id < TXN_W'(N_TRK)) && (rsp_flit_i.src_id < NID_W'(N_CLUSTER))
                   && (rsp_flit_i.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED});
  assign rsp_ok = rsp_valid_i && rsp_known && rsp_expected && !half_q[rsp_trk][rsp_src]
                && rsp_fits_op;

  // A data beat from the target that answered on RSP in this same cycle is a duplicate
  assign dat_known = (dat_flit_i.txn_id < TXN_W'(N_TRK)) && (dat_flit_i.src_id < NID_W'(N_CLUSTER))
                   && (dat_flit_i.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED});
  logic dat_fits;

  assign dat_fits = dat_known && dat_expected && !dat_is_stash
                  && !(rsp_ok && (rsp_trk == dat_trk) && (rsp_src == dat_src));
  assign dat_ok = dat_valid_i && dat_fits;
  assign dat_last = half_q[dat_trk][dat_src];

  // The response unit writes a data beat into the line buffer only when it fits here
  assign dat_ok_o = dat_fits;
  assign proto_err_o = {dat_valid_i && !dat_ok, rsp_valid_i && !rsp_ok};

  // Table update
  logic         [N_TRK-1:0] active_d;
  cluster_vec_t             unsent_d [N_TRK];
  cluster_vec_t             waiting_d[N_TRK];
  cluster_vec_t             half_d   [N_TRK];
  cluster_vec_t             holding_d[N_TRK];
  snp_sum_t                 sum_d    [N_TRK];

  // Reported entry
  logic                     done_valid_q;
  logic         [N_TRK-1:0] done_pick_q;

  always_comb begin
    active_d = active_q;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      unsent_d[t]  = unsent_q[t];
      waiting_d[t] = waiting_q[t];
      half_d[t]    = half_q[t];
      holding_d[t] = holding_q[t];
      sum_d[t]     = sum_q[t];
    end

    if (done_valid_q) begin
      active_d = active_d & ~done_pick_q;
    end

    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (load && send_gnt[t]) begin
        unsent_d[t] = unsent_rest[t];
      end
    end

    if (rsp_ok) begin
      waiting_d[rsp_trk][rsp_src] = 1'b0;
      holding_d[rsp_trk][rsp_src] = (rsp_flit_i.resp.state != ST_I);
      if (rsp_flit_i.resp.pass_dirty) begin
        sum_d[rsp_trk].dirty = 1'b1;
      end
      if (rsp_flit_i.opcode == RSP_SNP_RESP_FWDED) begin
        sum_d[rsp_trk].fwded = 1'b1;
      end
      if (rsp_is_stash && (rsp_flit_i.resp.state == ST_UD)) begin
        sum_d[rsp_trk].stash_accepted = 1'b1;
      end
      if (rsp_flit_i.resp_err inside {ERR_DERR, ERR_NDERR}) begin
        sum_d[rsp_trk].err = 1'b1;
      end
    end

    if (dat_ok) begin
      half_d[dat_trk][dat_src] = !dat_last;
      if (dat_last) begin
        waiting_d[dat_trk][dat_src] = 1'b0;
        holding_d[dat_trk][dat_src] = (dat_flit_i.resp.state != ST_I);
      end
      sum_d[dat_trk].data = 1'b1;
      if (dat_flit_i.resp.pass_dirty) begin
        sum_d[dat_trk].dirty = 1'b1;
      end
      if (dat_flit_i.poison != '0) begin
        sum_d[dat_trk].poison = 1'b1;
      end
      if (dat_flit_i.opcode == DAT_SNP_RESP_DATA_FWDED) begin
        sum_d[dat_trk].fwded = 1'b1;
      end
      if (dat_flit_i.resp_err inside {ERR_DERR, ERR_NDERR}) begin
        sum_d[dat_trk].err = 1'b1;
      end
    end

    // A new command never lands on an entry that is active, so it overrides nothing above
    if (cmd_take) begin
      active_d[cmd_i.trk]  = 1'b1;
      unsent_d[cmd_i.trk]  = cmd_i.targets;
      waiting_d[cmd_i.trk] = cmd_i.targets;
      half_d[cmd_i.trk]    = '0;
      holding_d[cmd_i.trk] = '0;
      sum_d[cmd_i.trk]     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      for (int unsigned t = 0; t < N_TRK; t++) begin
        unsent_q[t]  <= '0;
        waiting_q[t] <= '0;
        half_q[t]    <= '0;
        holding_q[t] <= '0;
        sum_q[t]     <= '0;
      end
    end else begin
      active_q <= active_d;
      for (int unsigned t = 0; t < N_TRK; t++) begin
        unsent_q[t]  <= unsent_d[t];
        waiting_q[t] <= waiting_d[t];
        half_q[t]    <= half_d[t];
        holding_q[t] <= holding_d[t];
        sum_q[t]     <= sum_d[t];
      end
    end
  end

  // Completion: one summary a cycle, lowest tracker first. We pick from the table's next state
  // and register the pick, so in the cycle in which the table shows an entry complete its pick
  // already sits in a register, and the summary is only an AND-OR over the one-hot pick. The
  // pick from the present table, a 64-bit prefix OR in front of that AND-OR, missed the clock
  // into the trackers. The AND-OR and the index stay after the register, because with the
  // answers' decode and the pick in front of them, they missed the clock into the register. A
  // complete entry takes no more answers and no command, so its row does not change while it
  // is reported.
  logic [N_TRK-1:0] complete_d;
  logic [N_TRK-1:0] pick_d;
  logic             any_d;
  logic [TRK_W-1:0] done_trk;
  snp_sum_t         done_sum;
  cluster_vec_t     done_holding;

  function automatic logic [N_TRK-1:0] lowest(logic [N_TRK-1:0] bits);
    logic [N_TRK-1:0] result;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      result[t] = bits[t] && ((bits & ((N_TRK'(1) << t) - 1'b1)) == '0);
    end
    return result;
  endfunction

  // The answer checks (rsp_ok, dat_ok) come late, so the pick is made four ways ahead of them
  // and the checks only choose among the four. Each entry tests the answers against its own row,
  // with no 64-way row select behind the answer's tracker index: it joins when an answer names
  // it and closes its last target. Where both answers close the last two targets of one entry,
  // the data answer's term takes it. The select leaves out the duplicate test of dat_ok, so
  // rsp_ok and the data check arrive side by side. This is safe because a duplicate beat closes
  // nothing: rsp_ok needs the target's half flag clear, and a closing beat needs it set.
  logic [N_TRK-1:0] keep;
  logic [N_TRK-1:0] base;
  logic [N_TRK-1:0] rsp_closes;
  logic [N_TRK-1:0] dat_closes;
  logic [N_TRK-1:0] both_closes;
  logic [N_TRK-1:0] pick_none;
  logic [N_TRK-1:0] pick_rsp;
  logic [N_TRK-1:0] pick_dat;
  logic [N_TRK-1:0] pick_both;
  cluster_vec_t     rsp_bit;
  cluster_vec_t     dat_bit;
  logic             dat_alone_ok;

  always_comb begin
    rsp_bit = cluster_vec_t'(1) << rsp_src;
    dat_bit = cluster_vec_t'(1) << dat_src;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      keep[t] = active_q[t] && !(done_valid_q && done_pick_q[t]);
      base[t] = (keep[t] && (waiting_q[t] == '0))
              || (cmd_valid_i && (cmd_i.trk == TRK_W'(t)) && !active_q[t] && (cmd_i.targets == '0));
      rsp_closes[t] = (rsp_trk == TRK_W'(t)) && ((waiting_q[t] & ~rsp_bit) == '0);
      dat_closes[t] = (dat_trk == TRK_W'(t)) && half_q[t][dat_src]
                    && ((waiting_q[t] & ~dat_bit) == '0);
      both_closes[t] = (dat_trk == TRK_W'(t)) && (rsp_trk == TRK_W'(t)) && half_q[t][dat_src]
                     && ((waiting_q[t] & ~dat_bit & ~rsp_bit) == '0);
    end

    pick_none = lowest(base);
    pick_rsp  = lowest(base | rsp_closes);
    pick_dat  = lowest(base | dat_closes);
    pick_both = lowest(base | rsp_closes | dat_closes | both_closes);

    dat_alone_ok = dat_valid_i && dat_known && dat_expected && !dat_is_stash;

    if (rsp_ok && dat_alone_ok) begin
      pick_d = pick_both;
      any_d  = ((base | rsp_closes | dat_closes | both_closes) != '0);
    end else if (rsp_ok) begin
      pick_d = pick_rsp;
      any_d  = ((base | rsp_closes) != '0);
    end else if (dat_alone_ok) begin
      pick_d = pick_dat;
      any_d  = ((base | dat_closes) != '0);
    end else begin
      pick_d = pick_none;
      any_d  = (base != '0);
    end
  end

  // The same completion from the table's next state, for the assertions
  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      complete_d[t] = active_d[t] && (waiting_d[t] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_pick_q  <= '0;
    end else begin
      done_valid_q <= any_d;
      done_pick_q  <= pick_d;
    end
  end

  always_comb begin
    done_trk = '0;
    done_sum = '0;
    done_holding = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      done_trk = done_trk | (done_pick_q[t] ? TRK_W'(t) : '0);
      done_sum = done_sum | (done_pick_q[t] ? sum_q[t] : '0);
      done_holding = done_holding | (done_pick_q[t] ? holding_q[t] : '0);
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o.trk = done_trk;
  assign done_o.data_rcvd = done_sum.data;
  assign done_o.data_dirty = done_sum.dirty;
  assign done_o.data_poison = done_sum.poison;
  assign done_o.fwded = done_sum.fwded;
  assign done_o.still_holding = done_holding;
  assign done_o.err = done_sum.err;
  assign done_o.stash_accepted = done_sum.stash_accepted;

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      info_q[cmd_i.trk].line <= cmd_i.line;
      info_q[cmd_i.trk].op <= cmd_i.op;
      info_q[cmd_i.trk].fwd_nid <= cmd_i.fwd_nid;
      info_q[cmd_i.trk].fwd_txn_id <= cmd_i.fwd_txn_id;
      info_q[cmd_i.trk].qos <= cmd_i.qos;
    end
  end

  assign active_o = active_q;
  assign busy_o = (active_q != '0) || out_valid_q;

  // Handshakes
  `SHN_ASSERT_HANDSHAKE(a_snp_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_snp_out_stable, snp_valid_o, snp_ready_i, snp_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_KNOWN(a_snp_valid_known, {snp_valid_o, done_valid_o, cmd_ready_o}, clk_i, rst_ni)

  // A tracker has one snoop in flight, and a forwarding snoop goes to the single owner
  `SHN_ASSERT_NEVER(
      a_snp_cmd_busy_trk,
      cmd_valid_i && active_q[cmd_i.trk] && !(done_valid_o && (done_o.trk == cmd_i.trk)), clk_i,
      rst_ni)
  `SHN_ASSERT(a_snp_fwd_single, cmd_valid_i && is_fwd(cmd_i.op) |-> $onehot(cmd_i.targets), clk_i,
              rst_ni)
  `SHN_ASSERT(a_snp_stash_single,
              cmd_valid_i && (cmd_i.op == SNP_STASH) |-> $onehot(cmd_i.targets), clk_i, rst_ni)
  `SHN_ASSERT(
      a_snp_sends_lowest,
      load |-> (unsent_q[send_trk] ^ unsent_rest[send_trk]) == (cluster_vec_t'(1) << send_tgt),
      clk_i, rst_ni)

  `SHN_ASSERT(a_snp_pick_ahead, (pick_d == lowest(complete_d)) && (any_d == (complete_d != '0)),
              clk_i, rst_ni)

  // The registered summary is exactly what the present table shows: the lowest complete entry
  // and its own answers
  logic [N_TRK-1:0] complete_q;

  always_comb begin
    for (int unsigned t = 0; t < N_TRK; t++) begin
      complete_q[t] = active_q[t] && (waiting_q[t] == '0);
    end
  end

  `SHN_ASSERT(a_snp_done_valid, done_valid_o == (complete_q != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_snp_done_active, done_valid_o |-> complete_q[done_o.trk], clk_i, rst_ni)
  `SHN_ASSERT(a_snp_done_lowest, done_valid_o |-> (done_pick_q == (N_TRK'(1) << done_o.trk))
              && (complete_q & ((N_TRK'(1) << done_o.trk) - 1'b1)) == '0, clk_i, rst_ni)
  `SHN_ASSERT(a_snp_done_summary, done_valid_o |-> (done_sum == sum_q[done_o.trk])
              && (done_o.still_holding == holding_q[done_o.trk]), clk_i, rst_ni)
  `SHN_ASSERT(a_snp_flit_target, snp_valid_o |-> snp_flit_o.tgt_id < NID_W'(N_CLUSTER), clk_i,
              rst_ni)

  // Table invariants
  for (genvar t = 0; t < N_TRK; t++) begin : g_inv
    `SHN_ASSERT(a_unsent_waiting, (unsent_q[t] & ~waiting_q[t]) == '0, clk_i, rst_ni)
    `SHN_ASSERT(a_half_waiting, (half_q[t] & ~waiting_q[t]) == '0, clk_i, rst_ni)
    `SHN_ASSERT(a_idle_clear, !active_q[t] |-> (waiting_q[t] == '0) && (unsent_q[t] == '0), clk_i,
                rst_ni)
  end

  // Cases the tests must reach
  `SHN_COVER(c_snp_fwd_sent, evt_dct_o, clk_i, rst_ni)
  `SHN_COVER(c_snp_rsp_and_dat, rsp_ok && dat_ok, clk_i, rst_ni)
  `SHN_COVER(c_snp_two_done, $countones(complete_q) > 1, clk_i, rst_ni)
  `SHN_COVER(c_snp_backpressure, snp_valid_o && !snp_ready_i && send_any, clk_i, rst_ni)
  `SHN_COVER(c_snp_stash_accepted, done_valid_o && done_o.stash_accepted, clk_i, rst_ni)

endmodule
