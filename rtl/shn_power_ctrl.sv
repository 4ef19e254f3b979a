// Power controller, on the free-running clock. Each unit's clock enable is a register that opens
// one cycle ahead of the unit's work: when the unit or a unit feeding it is active, or a wake
// source says work arrives next cycle, and it stays open cg_hold cycles after. A Q-channel request
// is accepted only when the whole node is quiet, and then every unit clock stops but for APB
// transfers, and the RAMs retain. Way groups are taken down (close, wait for locks, flush every
// set, drain, OFF) and back up when software asks.
module shn_power_ctrl
  import shn_pkg::*;
#(
    // Bit [u][p] is set where unit p drives a valid or an event into unit u
    parameter logic [N_UNIT-1:0][N_UNIT-1:0] UNIT_FEEDS = '0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the power fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_cfg_t                      cfg_i,
    input  shn_trk_lock_t [    N_TRK-1:0] trk_lock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   N_UNIT-1:0] unit_busy_i,
    input  logic          [   N_UNIT-1:0] unit_wake_i,
    input  logic          [   N_UNIT-1:0] unit_early_i,
    input  logic                          apb_sel_i,
    output logic          [   N_UNIT-1:0] cg_en_o,
    input  logic                          init_done_i,
    input  logic          [    N_TRK-1:0] trk_free_i,
    input  logic          [          4:0] rx_empty_i,
    input  logic          [          4:0] tx_idle_i,
    input  logic                          wbq_empty_i,
    input  logic          [ N_WAYGRP-1:0] wbq_grp_pending_i,
    input  logic          [ N_WAYGRP-1:0] da_grp_pending_i,
    input  logic                          scrub_busy_i,
    input  logic                          scrub_active_i,
    output logic                          scrub_due_o,
    input  logic                          qreqn_i,
    output logic                          qacceptn_o,
    output logic                          qdeny_o,
    output logic                          qactive_o,
    output logic                          flush_valid_o,
    output logic          [SLC_SET_W-1:0] flush_set_o,
    output logic          [          1:0] flush_grp_o,
    input  logic                          flush_ready_i,
    input  logic                          flush_done_valid_i,
    input  logic                          flush_done_whole_i,
    output logic                          flush_active_o,
    output logic          [ N_WAYGRP-1:0] grp_closed_o,
    output logic          [ N_WAYGRP-1:0] grp_off_o,
    output shn_pwr_e      [N_RAM_GRP-1:0] ram_pwr_o,
    output logic          [          3:0] status_o
);

  `include "shn_assert.svh"

  localparam int unsigned GRP_W = $clog2(N_WAYGRP);
  localparam int unsigned OUT_W = SLC_SET_W + 1;

  typedef enum logic [1:0] {
    Q_RUN,
    Q_STOPPED,
    Q_DENIED
  } q_state_e;

  typedef enum logic [2:0] {
    G_ON,
    G_CLOSE,
    G_FLUSH_WAIT,
    G_FLUSH,
    G_DRAIN,
    G_OFF,
    G_WAKE
  } grp_state_e;

  q_state_e q_state_q;
  logic     stopped;
  logic     stop_asked;
  logic     qreqn;

  // The system power controller runs on its own clock, so its request is synchronized first
  shn_sync #(
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreqn)
  );

  assign stopped = (q_state_q == Q_STOPPED);
  assign stop_asked = (q_state_q == Q_RUN) && !qreqn;

  // Clock enables
  logic [N_UNIT-1:0][3:0] hold_q;
  logic [N_UNIT-1:0]      unit_active;

  always_comb begin
    unit_active = unit_busy_i | unit_wake_i;
    unit_active[U_DATA] = unit_active[U_DATA] | scrub_due_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      for (int unsigned u = 0; u < N_UNIT; u++) begin
        if (unit_active[u]) begin
          hold_q[u] <= cfg_i.cg_hold;
        end else if (hold_q[u] != '0) begin
          hold_q[u] <= hold_q[u] - 1'b1;
        end
      end
    end
  end


  // Way groups held by trackers, registered for timing
  logic [N_WAYGRP-1:0] grp_locked;
  logic [N_WAYGRP-1:0] grp_locked_q;

  always_comb begin
    grp_locked = '0;
    for (int unsigned t = 0; t < N_TRK; t++) begin
      if (trk_lock_i[t].slc_valid) begin
        grp_locked[trk_lock_i[t].slc_way[WAY_W-1-:GRP_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_locked_q <= '0;
    end else begin
      grp_locked_q <= grp_locked;
    end
  end

  // Flush walker: one pass per set of the range, in order, then the sets that
  // came back not whole are walked again until a walk finds every set whole
  grp_state_e [N_WAYGRP-1:0] grp_state_q;
  logic [N_WAYGRP-1:0] grp_waiting;
  logic [GRP_W-1:0] next_grp;
  logic walk_q;
  logic abort_q;
  logic [GRP_W-1:0] walk_grp_q;
  logic issuing_q;
  logic [SLC_SET_W-1:0] issue_set_q;
  logic [SLC_SET_W-1:0] end_set_q;
  logic [SLC_SET_W-1:0] result_set_q;
  logic [OUT_W-1:0] outstanding_q;
  logic fail_q;
  logic [SLC_SET_W-1:0] fail_lo_q;
  logic [SLC_SET_W-1:0] fail_hi_q;
  logic issue;
  logic walk_start;
  logic walk_end;
  logic walk_clean;
  logic walk_abort;
  logic retry_lo_now;
  logic [SLC_SET_W-1:0] retry_lo;
  logic [SLC_SET_W-1:0] retry_hi;
  logic retry_any;
  logic [OUT_W-1:0] outstanding_d;

  always_comb begin
    next_grp = '0;
    for (int g = N_WAYGRP - 1; g >= 0; g--) begin
      grp_waiting[g] = (grp_state_q[g] == G_FLUSH_WAIT) && cfg_i.waygrp_off_req[g];
      if (grp_waiting[g]) begin
        next_grp = GRP_W'(g);
      end
    end
  end

  assign walk_start = !walk_q && (grp_waiting != '0) && !stopped;
  // Software took its request back: finish the pass on offer, then stop
  assign walk_abort = walk_q && (abort_q || !cfg_i.waygrp_off_req[walk_grp_q]);
  assign flush_valid_o = walk_q && issuing_q;
  assign flush_set_o = issue_set_q;
  assign flush_grp_o = walk_grp_q;
  assign issue = flush_valid_o && flush_ready_i;

  // The pipeline's ready and result come late in the cycle, so the count's next value is picked
  // from values prepared from the register, not added after them
  always_comb begin
    unique case ({issue, flush_done_valid_i})
      2'b10:   outstanding_d = outstanding_q + 1'b1;
      2'b01:   outstanding_d = outstanding_q - 1'b1;
      default: outstanding_d = outstanding_q;
    endcase
  end

  // Failures of this walk, including a result arriving in this cycle
  assign retry_lo_now = flush_done_valid_i && !flush_done_whole_i;
  assign retry_any = fail_q || retry_lo_now;
  assign retry_lo = (fail_q && !(retry_lo_now && (result_set_q < fail_lo_q))) ? fail_lo_q : result_set_q;
  assign retry_hi = (fail_q && !(retry_lo_now && (result_set_q > fail_hi_q))) ? fail_hi_q : result_set_q;

  // The walk (or a stop after an abort) ends when nothing is left to issue or return. Nothing
  // issues once issuing_q is low, so only a result can still change the count.
  assign walk_end = walk_q && !issuing_q
                  && (outstanding_q == (flush_done_valid_i ? OUT_W'(1) : OUT_W'(0)));
  assign walk_clean = walk_end && !walk_abort && !retry_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      abort_q <= 1'b0;
      walk_grp_q <= '0;
      issuing_q <= 1'b0;
      issue_set_q <= '0;
      end_set_q <= '0;
      result_set_q <= '0;
      outstanding_q <= '0;
      fail_q <= 1'b0;
      fail_lo_q <= '0;
      fail_hi_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;

      if (walk_abort) begin
        abort_q <= 1'b1;
      end

      if (walk_start) begin
        walk_q <= 1'b1;
        abort_q <= 1'b0;
        walk_grp_q <= next_grp;
        issuing_q <= 1'b1;
        issue_set_q <= '0;
        end_set_q <= SLC_SET_W'(SLC_SETS - 1);
        result_set_q <= '0;
        fail_q <= 1'b0;
      end

      if (issue) begin
        issue_set_q <= issue_set_q + 1'b1;
        if ((issue_set_q == end_set_q) || walk_abort) begin
          issuing_q <= 1'b0;
        end
      end

      if (flush_done_valid_i) begin
        result_set_q <= result_set_q + 1'b1;
        if (retry_lo_now) begin
          fail_q <= 1'b1;
          fail_lo_q <= retry_lo;
          fail_hi_q <= retry_hi;
        end
      end

      // Walk again over the range that had sets not flushed whole
      if (walk_end) begin
        if (walk_abort || !retry_any) begin
          walk_q  <= 1'b0;
          abort_q <= 1'b0;
        end else begin
          issuing_q <= 1'b1;
          issue_set_q <= retry_lo;
          end_set_q <= retry_hi;
          result_set_q <= retry_lo;
          fail_q <= 1'b0;
        end
      end
    end
  end

  assign flush_active_o = walk_q;

  // Way-group sequences, frozen while stopped. A pass decided in the cycle before the close
  // shows its lock in grp_locked_q only in the second cycle of G_CLOSE, so the lock check waits
  // for that cycle.
  logic [N_WAYGRP-1:0][15:0] wake_count_q;
  logic [N_WAYGRP-1:0]       close_settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_state_q    <= {N_WAYGRP{G_ON}};
      wake_count_q   <= '0;
      close_settle_q <= '0;
    end else if (!stopped) begin
      for (int unsigned g = 0; g < N_WAYGRP; g++) begin
        unique case (grp_state_q[g])
          G_ON: begin
            close_settle_q[g] <= 1'b1;
            if (cfg_i.waygrp_off_req[g]) begin
              grp_state_q[g] <= G_CLOSE;
            end
          end
          G_CLOSE: begin
            close_settle_q[g] <= 1'b0;
            if (!cfg_i.waygrp_off_req[g]) begin
              grp_state_q[g] <= G_ON;
            end else if (!close_settle_q[g] && !grp_locked_q[g]) begin
              grp_state_q[g] <= G_FLUSH_WAIT;
            end
          end
          G_FLUSH_WAIT: begin
            if (!cfg_i.waygrp_off_req[g]) begin
              grp_state_q[g] <= G_ON;
            end else if (walk_start && (next_grp == GRP_W'(g))) begin
              grp_state_q[g] <= G_FLUSH;
            end
          end
          G_FLUSH: begin
            if (walk_end && walk_abort) begin
              grp_state_q[g] <= G_ON;
            end else if (walk_clean) begin
              grp_state_q[g] <= G_DRAIN;
            end
          end
          G_DRAIN: begin
            if (!cfg_i.waygrp_off_req[g]) begin
              grp_state_q[g] <= G_ON;
            end else if (!wbq_grp_pending_i[g] && !da_grp_pending_i[g] && !grp_locked_q[g]) begin
              grp_state_q[g] <= G_OFF;
            end
          end
          // The group opens PWR_UP_DELAY cycles after its RAMs show ON, which is the cycle
          // after OFF, so a zero delay skips G_WAKE
          G_OFF: begin
            if (!cfg_i.waygrp_off_req[g]) begin
              grp_state_q[g]  <= (cfg_i.pwr_up_delay == '0) ? G_ON : G_WAKE;
              wake_count_q[g] <= cfg_i.pwr_up_delay - 1'b1;
            end
          end
          G_WAKE: begin
            if (wake_count_q[g] == '0) begin
              grp_state_q[g] <= G_ON;
            end else begin
              wake_count_q[g] <= wake_count_q[g] - 1'b1;
            end
          end
          default: grp_state_q[g] <= G_ON;
        endcase
      end
    end
  end

  // Group status and RAM power states. A request closes the group in its own cycle, before the
  // sequence starts. The tag pipeline adds that request bit from the configuration itself, so the
  // closed output leaves the state registers alone and no path runs from the configuration port.
  logic [N_WAYGRP-1:0] grp_moving;
  logic [N_WAYGRP-1:0] grp_closed;

  always_comb begin
    for (int unsigned g = 0; g < N_WAYGRP; g++) begin
      grp_closed[g] = (grp_state_q[g] != G_ON) || cfg_i.waygrp_off_req[g];
      grp_closed_o[g] = (grp_state_q[g] != G_ON);
      grp_off_o[g] = (grp_state_q[g] inside {G_OFF, G_WAKE});
      grp_moving[g] = !(grp_state_q[g] inside {G_ON, G_OFF});
      // A waking group is powered while it stays closed for the delay
      if (grp_state_q[g] == G_OFF) begin
        ram_pwr_o[RG_DATA0+g] = PWR_OFF;
      end else if (stopped) begin
        ram_pwr_o[RG_DATA0+g] = PWR_RETAIN;
      end else begin
        ram_pwr_o[RG_DATA0+g] = PWR_ON;
      end
    end
    ram_pwr_o[RG_TAG] = stopped ? PWR_RETAIN : PWR_ON;
    ram_pwr_o[RG_SF]  = stopped ? PWR_RETAIN : PWR_ON;
    ram_pwr_o[RG_LB]  = stopped ? PWR_RETAIN : PWR_ON;
  end

  // Bit g: way group g is on its way down or up, from the cycle of the request
  logic [N_WAYGRP-1:0] grp_busy;

  assign grp_busy = grp_moving | (grp_closed & ~grp_off_o);
  assign status_o = grp_busy;

  // Scrub interval timer. It counts the idle cycles between steps and stands still while the node
  // is stopped. The due flag is also held back while a Q-channel request waits, so that no step
  // can start in the cycle the node accepts.
  logic [15:0] scrub_timer_q;
  logic        scrub_due_q;
  logic [15:0] scrub_last;

  assign scrub_last = (cfg_i.scrub_interval == '0) ? '0 : cfg_i.scrub_interval - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_timer_q <= '0;
      scrub_due_q   <= 1'b0;
    end else if (!cfg_i.scrub_en || scrub_busy_i) begin
      scrub_timer_q <= '0;
      scrub_due_q   <= 1'b0;
    end else if (!stopped && !scrub_due_q) begin
      scrub_timer_q <= scrub_timer_q + 1'b1;
      scrub_due_q   <= (scrub_timer_q >= scrub_last);
    end
  end

  assign scrub_due_o = scrub_due_q && !stop_asked && !stopped;

  // The data array's clock opens in the cycle the due flag rises
  logic scrub_due_early;

  assign scrub_due_early = cfg_i.scrub_en && !scrub_busy_i && !stopped && !stop_asked
                         && !scrub_due_q && (scrub_timer_q >= scrub_last);

  // Q-channel: a request is accepted only when nothing in the node is moving
  logic quiet;

  assign quiet = (trk_free_i == '1) && (rx_empty_i == '1) && (tx_idle_i == '1) && wbq_empty_i
               && init_done_i && !walk_q && !scrub_active_i && (grp_busy == '0)
               && (unit_busy_i == '0) && (unit_wake_i == '0);

  q_state_e q_state_d;
  logic     qacceptn_q;
  logic     qdeny_q;

  always_comb begin
    q_state_d = q_state_q;
    unique case (q_state_q)
      // A request seen during initialization is answered once it is done
      Q_RUN: begin
        if (!qreqn && init_done_i) begin
          q_state_d = quiet ? Q_STOPPED : Q_DENIED;
        end
      end
      Q_STOPPED, Q_DENIED: begin
        if (qreqn) begin
          q_state_d = Q_RUN;
        end
      end
      default: q_state_d = Q_RUN;
    endcase
  end

  // The answer has flops of its own, loaded with the state, so that a re-encoded state cannot
  // glitch the outputs that the system controller samples on its own clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_state_q  <= Q_RUN;
      qacceptn_q <= 1'b1;
      qdeny_q    <= 1'b0;
    end else begin
      q_state_q  <= q_state_d;
      qacceptn_q <= (q_state_d != Q_STOPPED);
      qdeny_q    <= (q_state_d == Q_DENIED);
    end
  end

  assign qacceptn_o = qacceptn_q;
  assign qdeny_o = qdeny_q;
  // A flit that was sent to a stopped node anyway sits in its receive buffer and asks to run too.
  // The top ORs the flit-pending inputs in after this register, so that a node whose clock the
  // controller has stopped still raises qactive_o for a sender.
  logic qactive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qactive_q <= 1'b0;
    end else begin
      qactive_q <= init_done_i && ((rx_empty_i != '1) || (trk_free_i != '1));
    end
  end

  assign qactive_o = qactive_q;

  // Registered clock enables. While stopped, only an APB transfer runs the configuration port and
  // the partition table it writes, so APB works then and nothing else moves.
  localparam logic [N_UNIT-1:0] APB_UNITS = (N_UNIT'(1) << U_CFG) | (N_UNIT'(1) << U_PART);

  logic              stop_next;
  logic [N_UNIT-1:0] unit_own;
  logic [N_UNIT-1:0] unit_early;
  logic [N_UNIT-1:0] unit_need;
  logic [N_UNIT-1:0] cg_en_q;

  assign stop_next = (stop_asked && init_done_i && quiet) || (stopped && !qreqn);

  always_comb begin
    unit_own = unit_active;
    unit_early = unit_early_i;
    unit_early[U_PIPE] = unit_early[U_PIPE] | walk_start;
    unit_early[U_DATA] = unit_early[U_DATA] | scrub_due_early;
    for (int unsigned u = 0; u < N_UNIT; u++) begin
      unit_own[u] = unit_own[u] || (hold_q[u] != '0);
    end
    for (int unsigned u = 0; u < N_UNIT; u++) begin
      unit_need[u] = unit_own[u] || unit_early[u] || ((UNIT_FEEDS[u] & (unit_own | unit_early)) != '0);
    end
  end

  // Every enable resets open, so each unit sees its reset on a running clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_en_q <= '1;
    end else begin
      for (int unsigned u = 0; u < N_UNIT; u++) begin
        cg_en_q[u] <= stop_next ? (APB_UNITS[u] && apb_sel_i) : unit_need[u];
      end
    end
  end

  assign cg_en_o = cg_en_q;

  // Q-channel protocol, both sides
  `SHN_ASSERT_NEVER(a_q_accept_and_deny, !qacceptn_o && qdeny_o, clk_i, rst_ni)
  `SHN_ASSERT(a_q_outputs_match_state,
              (qacceptn_o == !stopped) && (qdeny_o == (q_state_q == Q_DENIED)), clk_i, rst_ni)
  `SHN_ASSERT(a_q_accept_on_req, $fell(qacceptn_o) |-> $past(!qreqn && quiet), clk_i, rst_ni)
  `SHN_ASSERT(a_q_exit_on_req, $rose(qacceptn_o) |-> $past(qreqn), clk_i, rst_ni)
  `SHN_ASSERT(a_q_deny_on_req, $rose(qdeny_o) |-> $past(!qreqn && init_done_i), clk_i, rst_ni)
  `SHN_ASSERT(a_q_deny_release, $fell(qdeny_o) |-> $past(qreqn), clk_i, rst_ni)
  // The controller may change qreqn_i in the first cycle that shows the answer, so a change
  // sampled at an edge is checked against the outputs of the cycle that this edge ends
  `SHN_ASSERT(a_q_req_in_run, $fell(qreqn_i) |-> qacceptn_o && !qdeny_o, clk_i, rst_ni)
  `SHN_ASSERT(a_q_req_release, $rose(qreqn_i) |-> !qacceptn_o || qdeny_o, clk_i, rst_ni)
  `SHN_ASSERT(a_q_active_held, init_done_i && ((rx_empty_i != '1) || (trk_free_i != '1)) |=> qactive_o,
              clk_i, rst_ni)

  // While stopped every clock is off and every RAM retains or is off
  `SHN_ASSERT(a_stop_clocks, stopped |-> ((cg_en_o & ~APB_UNITS) == '0), clk_i, rst_ni)
  for (genvar r = 0; r < N_RAM_GRP; r++) begin : g_ram_inv
    `SHN_ASSERT(a_stop_ram, stopped |-> (ram_pwr_o[r] != PWR_ON), clk_i, rst_ni)
  end

  // Enables: open with work, closed within the hold after it
  for (genvar u = 0; u < N_UNIT; u++) begin : g_cg_inv
    // The configuration port is left out: its APB setup cycle needs no clock edge
    if (u != U_CFG) begin : g_open
      `SHN_ASSERT(a_cg_open, !stopped && (unit_busy_i[u] || unit_wake_i[u]) |-> cg_en_o[u], clk_i,
                  rst_ni)
    end
    `SHN_ASSERT(a_cg_idle_32,
                ((((UNIT_FEEDS[u] | (N_UNIT'(1) << u)) & (unit_active | unit_early)) == '0)
                 && !(APB_UNITS[u] && apb_sel_i)) [* 32] |-> !cg_en_o[u],
                clk_i, rst_ni)
  end

  // Flush client handshake and ordering
  `SHN_ASSERT_HANDSHAKE(a_flush_stable, flush_valid_o, flush_ready_i, {flush_set_o, flush_grp_o},
                        clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_flush_result_unasked, flush_done_valid_i && (outstanding_q == '0), clk_i,
                    rst_ni)
  `SHN_ASSERT(a_flush_group_closed,
              flush_valid_o |-> grp_closed_o[flush_grp_o] && !grp_off_o[flush_grp_o], clk_i, rst_ni)

  // No access to a group that is off: no tracker holds one of its ways
  for (genvar g = 0; g < N_WAYGRP; g++) begin : g_grp_inv
    `SHN_ASSERT(a_off_closed, grp_off_o[g] |-> grp_closed_o[g], clk_i, rst_ni)
    `SHN_ASSERT(a_off_ram, (ram_pwr_o[RG_DATA0+g] == PWR_OFF) |-> grp_off_o[g], clk_i, rst_ni)
    `SHN_ASSERT(a_off_unlocked, grp_off_o[g] |-> !grp_locked[g], clk_i, rst_ni)
    `SHN_ASSERT(a_off_no_write_back, (grp_state_q[g] == G_OFF) |-> !wbq_grp_pending_i[g], clk_i,
                rst_ni)
    `SHN_ASSERT(a_off_after_drain,
                $rose(grp_off_o[g]) |-> $past(!wbq_grp_pending_i[g] && !da_grp_pending_i[g]), clk_i,
                rst_ni)
  end

  // Cases the tests must reach
  `SHN_COVER(c_pwr_walk_again, walk_end && !walk_abort && retry_any, clk_i, rst_ni)
  `SHN_COVER(c_pwr_walk_abort, walk_end && walk_abort, clk_i, rst_ni)
  `SHN_COVER(c_pwr_q_accept, $fell(qacceptn_o), clk_i, rst_ni)
  `SHN_COVER(c_pwr_q_deny, $rose(qdeny_o), clk_i, rst_ni)
  `SHN_COVER(c_pwr_cfg_while_stopped, stopped && cg_en_o[U_CFG], clk_i, rst_ni)

endmodule
