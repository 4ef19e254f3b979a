// Retried requests waiting for a protocol credit, and the choice of the next PCrdGrant.
// An entry counts the waiters of one requester, QoS class and credit type. A grant goes to the
// oldest starving entry, else to the oldest entry of the highest class, among the entries whose
// type can use the free tracker. The grant of each pool (every entry, or copy-backs alone) is
// chosen a cycle ahead into registers, with the effect of this cycle's grant and insert applied.
module shn_retry_table
  import shn_pkg::*;
#(
    parameter int unsigned ENTRIES = 32
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic      [     15:0] starve_thresh_i,
    // Insert one waiter
    input  logic                  ins_valid_i,
    input  logic      [NID_W-1:0] ins_src_i,
    input  logic      [QOS_W-1:0] ins_qos_i,
    input  shn_pcrd_e             ins_type_i,
    output logic                  ins_ready_o,
    // Trackers that a grant can hold
    input  logic                  gen_avail_i,
    input  logic                  cb_avail_i,
    // Next grant
    output logic                  gnt_valid_o,
    output logic      [NID_W-1:0] gnt_src_o,
    output logic      [QOS_W-1:0] gnt_qos_o,
    output shn_pcrd_e             gnt_type_o,
    input  logic                  gnt_take_i,
    output logic                  waiting_o,
    output logic                  wait_gen_o,
    output logic                  wait_cb_o
);

  `include "shn_assert.svh"

  localparam int unsigned CNT_W = TXN_W + 1;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned N_QOS = 2 ** QOS_W;
  localparam int unsigned POOL_ALL = 0;
  localparam int unsigned POOL_CB = 1;
  localparam int unsigned N_POOL = 2;
  localparam int unsigned PCRD_W = $bits(shn_pcrd_e);

  typedef struct packed {
    logic [NID_W-1:0] src;
    logic [QOS_W-1:0] qos;
    shn_pcrd_e        pcrd;
    logic [CNT_W-1:0] count;
    logic [AGE_W-1:0] age;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic               starving;
    logic [ENTRIES-1:0] onehot;
    logic [NID_W-1:0]   src;
    logic [QOS_W-1:0]   qos;
    shn_pcrd_e          pcrd;
  } choice_t;

  logic   [ENTRIES-1:0] valid_q;
  entry_t [ENTRIES-1:0] entry_q;
  // Set when the entry will be starving in the next cycle unless it is granted in this one
  logic   [ENTRIES-1:0] starve_next_q;
  choice_t [N_POOL-1:0] pick_q;

  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  logic [ENTRIES-1:0]              unused_oldest;

  // Oldest of a request vector by the age matrix
  function automatic logic [ENTRIES-1:0] oldest(input logic [ENTRIES-1:0] req,
                                                input logic [ENTRIES-1:0][ENTRIES-1:0] order);
    logic [ENTRIES-1:0] result;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        if (j != i && req[j] && order[j][i]) begin
          beaten = 1'b1;
        end
      end
      result[i] = req[i] && !beaten;
    end
    return result;
  endfunction

  // Class-first grant order as the specification words it, for the checks
  function automatic choice_t choose_by_class(input logic [ENTRIES-1:0] pool,
                                              input logic [ENTRIES-1:0] starve,
                                              input entry_t [ENTRIES-1:0] entries,
                                              input logic [ENTRIES-1:0][ENTRIES-1:0] order);
    choice_t            result;
    logic [ENTRIES-1:0] starving;
    logic [N_QOS-1:0]   class_waiting;
    logic [QOS_W-1:0]   top_class;
    logic [ENTRIES-1:0] top_members;
    logic [ENTRIES-1:0] candidates;

    starving = pool & starve;
    class_waiting = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (pool[e]) begin
        class_waiting[entries[e].qos] = 1'b1;
      end
    end

    top_class = '0;
    for (int unsigned q = 0; q < N_QOS; q++) begin
      if (class_waiting[q]) begin
        top_class = QOS_W'(q);
      end
    end

    for (int unsigned e = 0; e < ENTRIES; e++) begin
      top_members[e] = pool[e] && entries[e].qos == top_class;
    end
    candidates = (starving != '0) ? starving : top_members;

    result = '0;
    result.valid = (pool != '0);
    result.starving = (starving != '0);
    result.onehot = oldest(candidates, order);
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (result.onehot[e]) begin
        result.src  = entries[e].src;
        result.qos  = entries[e].qos;
        result.pcrd = entries[e].pcrd;
      end
    end
    return result;
  endfunction

  // Fields of a one-hot choice. Each bit is an OR over the entries, not an if-chain, because
  // synthesis cannot see that the choice is one-hot and would build a 32-deep priority multiplexer.
  function automatic logic [NID_W-1:0] select_src(input logic [ENTRIES-1:0] onehot,
                                                  input entry_t [ENTRIES-1:0] entries);
    logic [NID_W-1:0][ENTRIES-1:0] masked;
    logic [NID_W-1:0]              result;
    for (int unsigned b = 0; b < NID_W; b++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        masked[b][e] = onehot[e] && entries[e].src[b];
      end
      result[b] = |masked[b];
    end
    return result;
  endfunction

  function automatic logic [QOS_W-1:0] select_qos(input logic [ENTRIES-1:0] onehot,
                                                  input entry_t [ENTRIES-1:0] entries);
    logic [QOS_W-1:0][ENTRIES-1:0] masked;
    logic [QOS_W-1:0]              result;
    for (int unsigned b = 0; b < QOS_W; b++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        masked[b][e] = onehot[e] && entries[e].qos[b];
      end
      result[b] = |masked[b];
    end
    return result;
  endfunction

  function automatic shn_pcrd_e select_pcrd(input logic [ENTRIES-1:0] onehot,
                                            input entry_t [ENTRIES-1:0] entries);
    logic [PCRD_W-1:0][ENTRIES-1:0] masked;
    logic [PCRD_W-1:0]              result;
    for (int unsigned b = 0; b < PCRD_W; b++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        masked[b][e] = onehot[e] && entries[e].pcrd[b];
      end
      result[b] = |masked[b];
    end
    return shn_pcrd_e'(result);
  endfunction

  // Grant order over a set of entries, from registered state alone. Outside starvation an
  // entry wins when no other entry of the set ranks above it (a higher class, or the same class
  // and older), which is one level of AND-OR over a rank matrix instead of finding the top class
  // first.
  function automatic choice_t choose(input logic [ENTRIES-1:0] pool,
                                     input logic [ENTRIES-1:0] starve,
                                     input entry_t [ENTRIES-1:0] entries,
                                     input logic [ENTRIES-1:0][ENTRIES-1:0] order,
                                     input logic [ENTRIES-1:0][ENTRIES-1:0] rank);
    choice_t            result;
    logic [ENTRIES-1:0] starving;
    logic [ENTRIES-1:0] first_starving;
    logic [ENTRIES-1:0] first_ranked;

    starving = pool & starve;
    first_starving = oldest(starving, order);
    first_ranked = oldest(pool, rank);

    result = '0;
    result.valid = (pool != '0);
    result.starving = (starving != '0);
    result.onehot = result.starving ? first_starving : first_ranked;
    result.src = select_src(result.onehot, entries);
    result.qos = select_qos(result.onehot, entries);
    result.pcrd = select_pcrd(result.onehot, entries);
    return result;
  endfunction

  // Insert: the matching entry, else the first free one
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] free_first;
  logic [ENTRIES-1:0] ins_new;
  logic [ENTRIES-1:0] ins_hit;
  logic               ins;
  logic               ins_any_new;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      match[e] = valid_q[e] && entry_q[e].src == ins_src_i && entry_q[e].qos == ins_qos_i
          && entry_q[e].pcrd == ins_type_i;
    end
  end

  // Lowest free entry, by a tree of pairwise choices. A prefix OR of the free entries was built
  // as a chain over all of them, and the chain led the path to the registered choice.
  localparam int unsigned IDX_W = $clog2(ENTRIES);

  logic             free_any;
  logic [IDX_W-1:0] free_idx;

  always_comb begin
    logic [ENTRIES-1:0]            any;
    logic [ENTRIES-1:0][IDX_W-1:0] idx;
    any = ~valid_q;
    idx = '0;
    for (int unsigned level = 0; level < IDX_W; level++) begin
      for (int unsigned n = 0; n < (ENTRIES >> (level + 1)); n++) begin
        idx[n] = any[2*n] ? idx[2*n] : (idx[2*n+1] | IDX_W'(1 << level));
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    free_any = any[0];
    free_idx = idx[0];
  end

  // A full table is registered, because synthesis shared its AND with the prefix above and
  // put the insert's ready at the end of a ripple chain
  logic               full_q;

  assign free_first = free_any ? (ENTRIES'(1) << free_idx) : '0;
  assign ins_ready_o = (match != '0) || !full_q;
  assign ins = ins_valid_i && ins_ready_o;
  assign ins_any_new = ins && match == '0;
  assign ins_hit = ins ? match : '0;
  assign ins_new = ins_any_new ? free_first : '0;

  // Offered grant, from the registered choice of the pool that the free trackers serve
  logic               from_all;
  logic [ENTRIES-1:0] take;
  logic [ENTRIES-1:0] requeue;

  assign from_all = gen_avail_i;

  assign gnt_valid_o = from_all ? pick_q[POOL_ALL].valid : cb_avail_i && pick_q[POOL_CB].valid;
  assign gnt_src_o   = from_all ? pick_q[POOL_ALL].src : pick_q[POOL_CB].src;
  assign gnt_qos_o   = from_all ? pick_q[POOL_ALL].qos : pick_q[POOL_CB].qos;
  assign gnt_type_o  = from_all ? pick_q[POOL_ALL].pcrd : pick_q[POOL_CB].pcrd;
  assign take        = !gnt_take_i ? '0 : from_all ? pick_q[POOL_ALL].onehot
                                                   : pick_q[POOL_CB].onehot;
  assign waiting_o   = (valid_q != '0);

  // Waiters by credit type
  logic [ENTRIES-1:0] is_cb;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      is_cb[e] = (entry_q[e].pcrd == PCRD_COPY_BACK);
    end
  end

  assign wait_gen_o = ((valid_q & ~is_cb) != '0);
  assign wait_cb_o  = ((valid_q & is_cb) != '0);

  // A granted entry with waiters left goes to the back of the order
  logic [ENTRIES-1:0] count_one;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      count_one[e] = (entry_q[e].count == CNT_W'(1));
      requeue[e]   = take[e] && (!count_one[e] || ins_hit[e]);
    end
  end

  shn_age_matrix #(
      .N(ENTRIES)
  ) u_order (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enter_i (ins_new | requeue),
      .req_i   ('0),
      .oldest_o(unused_oldest),
      .older_o (older)
  );

  // Rank outside starvation: rank[j][e] is set when entry j goes before entry e
  logic [ENTRIES-1:0][ENTRIES-1:0] rank;

  always_comb begin
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        rank[j][e] = entry_q[j].qos > entry_q[e].qos
            || (entry_q[j].qos == entry_q[e].qos && older[j][e]);
      end
    end
  end

  // Next choice of each pool, for each entry that this cycle's grant can take. The granted
  // entry leaves the pool, and comes back below as the youngest, not starving, if it keeps
  // waiters. When the general pool's choice is a copy-back it is the copy-back pool's choice
  // too, so excluding the copy-back pool's choice covers both.
  localparam int unsigned N_REST = 5;
  localparam int unsigned ALL_KEEP = 0;
  localparam int unsigned ALL_MINUS_ALL = 1;
  localparam int unsigned ALL_MINUS_CB = 2;
  localparam int unsigned CB_KEEP = 3;
  localparam int unsigned CB_MINUS_CB = 4;

  logic    [N_REST-1:0][ENTRIES-1:0] rest_pool;
  choice_t [N_REST-1:0]              rest;

  assign rest_pool[ALL_KEEP]      = valid_q;
  assign rest_pool[ALL_MINUS_ALL] = valid_q & ~pick_q[POOL_ALL].onehot;
  assign rest_pool[ALL_MINUS_CB]  = valid_q & ~pick_q[POOL_CB].onehot;
  assign rest_pool[CB_KEEP]       = valid_q & is_cb;
  assign rest_pool[CB_MINUS_CB]   = valid_q & is_cb & ~pick_q[POOL_CB].onehot;

  always_comb begin
    for (int unsigned r = 0; r < N_REST; r++) begin
      rest[r] = choose(rest_pool[r], starve_next_q, entry_q, older, rank);
    end
  end

  // Index of each registered choice
  logic [N_POOL-1:0][IDX_W-1:0] pick_idx;

  always_comb begin
    for (int unsigned p = 0; p < N_POOL; p++) begin
      pick_idx[p] = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        pick_idx[p] = pick_idx[p] | (pick_q[p].onehot[e] ? IDX_W'(e) : '0);
      end
    end
  end

  // This cycle's grant and new entry, both the youngest in the next cycle and not starving.
  // Each beats the rest only if no entry there has its class or a higher one.
  choice_t                           inserted;
  logic    [N_POOL-1:0]              granted_last;
  logic    [N_POOL-1:0]              granted_match;
  logic    [N_POOL-1:0]              new_older;
  logic    [N_POOL-1:0][ENTRIES-1:0] granted_level;
  logic    [ENTRIES-1:0]             new_level;
  logic                              new_entry;

  always_comb begin
    for (int unsigned p = 0; p < N_POOL; p++) begin
      granted_last[p]  = ((pick_q[p].onehot & ~count_one) == '0);
      granted_match[p] = ((pick_q[p].onehot & match) != '0);
      // Two entries that enter together are ordered by index
      new_older[p]     = free_any && ((pick_q[p].onehot == '0) || (free_idx < pick_idx[p]));
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        granted_level[p][e] = entry_q[e].qos >= pick_q[p].qos;
      end
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      new_level[e] = entry_q[e].qos >= ins_qos_i;
    end
    inserted        = '0;
    inserted.valid  = 1'b1;
    inserted.onehot = free_first;
    inserted.src    = ins_src_i;
    inserted.qos    = ins_qos_i;
    inserted.pcrd   = ins_type_i;
  end

  assign new_entry = (match == '0) && !full_q;

  // Best of the rest, the granted entry and the new one. A starving entry of the rest wins
  // outright, and entries already in the table are older than both newcomers. Every compare is
  // made from registers and the head flit, so the late grant and insert only steer the last
  // multiplexer.
  function automatic choice_t settle(input choice_t rest_best, input logic [ENTRIES-1:0] pool,
                                     input choice_t grant, input logic [ENTRIES-1:0] grant_level,
                                     input logic stays, input logic grant_last,
                                     input logic grant_match, input choice_t newcomer,
                                     input logic [ENTRIES-1:0] newcomer_level, input logic new_in,
                                     input logic newer_than_grant, input logic insert);
    logic    open;
    logic    grant_beats_rest;
    logic    new_beats_rest;
    logic    new_beats_grant;
    logic    grant_best;
    logic    pick_new;
    choice_t result;

    open             = !rest_best.starving;
    grant_beats_rest = open && ((pool & grant_level) == '0);
    new_beats_rest   = new_in && open && ((pool & newcomer_level) == '0);
    new_beats_grant  = new_in && (newcomer.qos > grant.qos
                                  || (newcomer.qos == grant.qos && newer_than_grant));

    grant_best = stays && grant_beats_rest && (!grant_last || (insert && grant_match));
    pick_new   = insert && (grant_best ? new_beats_grant : new_beats_rest);

    result = rest_best;
    if (pick_new) begin
      result = newcomer;
    end else if (grant_best) begin
      result          = grant;
      result.starving = 1'b0;
    end
    return result;
  endfunction

  logic                 fire_all;
  logic                 fire_cb;
  logic                 cb_granted;
  logic                 new_cb;
  choice_t [N_POOL-1:0] pick_d;

  assign fire_all   = gnt_take_i && from_all;
  assign fire_cb    = gnt_take_i && !from_all;
  assign cb_granted = fire_cb || (fire_all && pick_q[POOL_ALL].pcrd == PCRD_COPY_BACK);
  assign new_cb     = new_entry && ins_type_i == PCRD_COPY_BACK;

  always_comb begin
    if (fire_all) begin
      pick_d[POOL_ALL] = settle(rest[ALL_MINUS_ALL], rest_pool[ALL_MINUS_ALL], pick_q[POOL_ALL],
                                granted_level[POOL_ALL], 1'b1, granted_last[POOL_ALL],
                                granted_match[POOL_ALL], inserted, new_level, new_entry,
                                new_older[POOL_ALL], ins);
    end else if (fire_cb) begin
      pick_d[POOL_ALL] = settle(rest[ALL_MINUS_CB], rest_pool[ALL_MINUS_CB], pick_q[POOL_CB],
                                granted_level[POOL_CB], 1'b1, granted_last[POOL_CB],
                                granted_match[POOL_CB], inserted, new_level, new_entry,
                                new_older[POOL_CB], ins);
    end else begin
      pick_d[POOL_ALL] = settle(rest[ALL_KEEP], rest_pool[ALL_KEEP], pick_q[POOL_ALL],
                                granted_level[POOL_ALL], 1'b0, 1'b1, 1'b0, inserted, new_level,
                                new_entry, 1'b0, ins);
    end

    if (cb_granted) begin
      pick_d[POOL_CB] = settle(rest[CB_MINUS_CB], rest_pool[CB_MINUS_CB], pick_q[POOL_CB],
                               granted_level[POOL_CB], 1'b1, granted_last[POOL_CB],
                               granted_match[POOL_CB], inserted, new_level, new_cb,
                               new_older[POOL_CB], ins);
    end else begin
      pick_d[POOL_CB] = settle(rest[CB_KEEP], rest_pool[CB_KEEP], pick_q[POOL_CB],
                               granted_level[POOL_CB], 1'b0, 1'b1, 1'b0, inserted, new_level,
                               new_cb, 1'b0, ins);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick_d;
    end
  end

  // Full table, a cycle early. The table fills when no entry leaves and either every entry is
  // in use or a new one takes the last free entry, which keeps the late insert off a 32-input AND.
  logic leave_any;
  logic one_free;

  assign leave_any = ((take & ~requeue) != '0);
  assign one_free  = free_any && ((~valid_q & ~free_first) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= !leave_any && (!free_any || (one_free && ins_any_new));
    end
  end

  // Entry update
  logic starve_never;
  logic starve_at_one;

  logic [ENTRIES-1:0][AGE_W-1:0] age_up;
  // Count plus and minus one, bit by bit. Written as sums they were merged into one adder
  // behind the late grant and insert.
  logic [ENTRIES-1:0][CNT_W-1:0] count_up;
  logic [ENTRIES-1:0][CNT_W-1:0] count_down;

  assign starve_never  = (starve_thresh_i == '1);
  assign starve_at_one = (starve_thresh_i == '0);

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      age_up[e] = (entry_q[e].age != '1) ? entry_q[e].age + 1'b1 : entry_q[e].age;
      for (int unsigned b = 0; b < CNT_W; b++) begin
        logic [CNT_W-1:0] below;
        below = CNT_W'((1 << b) - 1);
        count_up[e][b]   = entry_q[e].count[b] ^ ((entry_q[e].count | ~below) == '1);
        count_down[e][b] = entry_q[e].count[b] ^ ((entry_q[e].count & below) == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      entry_q       <= '0;
      starve_next_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (ins_new[e]) begin
          valid_q[e]       <= 1'b1;
          entry_q[e].src   <= ins_src_i;
          entry_q[e].qos   <= ins_qos_i;
          entry_q[e].pcrd  <= ins_type_i;
          entry_q[e].count <= CNT_W'(1);
          entry_q[e].age   <= '0;
          starve_next_q[e] <= starve_at_one;
        end else if (valid_q[e]) begin
          if (take[e] && !requeue[e]) begin
            valid_q[e] <= 1'b0;
          end
          if (ins_hit[e] && !take[e]) begin
            entry_q[e].count <= count_up[e];
          end else if (take[e] && !ins_hit[e]) begin
            entry_q[e].count <= count_down[e];
          end
          if (take[e]) begin
            entry_q[e].age   <= '0;
            starve_next_q[e] <= starve_at_one;
          end else begin
            entry_q[e].age   <= age_up[e];
            starve_next_q[e] <= age_up[e] >= starve_thresh_i && !starve_never;
          end
        end
      end
    end
  end

  // Checks. A new threshold reaches the registered choice two cycles late.
  logic [ENTRIES-1:0] starving_now;
  choice_t            all_now;
  choice_t            cb_now;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      starving_now[e] = entry_q[e].age > starve_thresh_i;
    end
    all_now = choose_by_class(valid_q, starving_now, entry_q, older);
    cb_now  = choose_by_class(valid_q & is_cb, starving_now, entry_q, older);
  end

  `SHN_ASSERT(a_rt_take_valid, gnt_take_i |-> gnt_valid_o, clk_i, rst_ni)
  `SHN_ASSERT(a_rt_one_match, $onehot0(match), clk_i, rst_ni)
  `SHN_ASSERT(a_rt_full, full_q == (&valid_q), clk_i, rst_ni)
  `SHN_ASSERT(a_rt_pick_all_valid, pick_q[POOL_ALL].valid == (valid_q != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_rt_pick_cb_valid, pick_q[POOL_CB].valid == wait_cb_o, clk_i, rst_ni)
  `SHN_ASSERT(a_rt_pick_all_live, pick_q[POOL_ALL].valid |-> $onehot(pick_q[POOL_ALL].onehot)
              && (pick_q[POOL_ALL].onehot & valid_q) != '0, clk_i, rst_ni)
  `SHN_ASSERT(a_rt_pick_cb_live, pick_q[POOL_CB].valid |-> $onehot(pick_q[POOL_CB].onehot)
              && (pick_q[POOL_CB].onehot & valid_q & is_cb) != '0
              && pick_q[POOL_CB].pcrd == PCRD_COPY_BACK, clk_i, rst_ni)
  `SHN_ASSERT(a_rt_pick_same_cb, pick_q[POOL_ALL].valid && pick_q[POOL_ALL].pcrd == PCRD_COPY_BACK
              |-> pick_q[POOL_ALL].onehot == pick_q[POOL_CB].onehot, clk_i, rst_ni)
  // The registered choice is the one that the registered state gives now
  `SHN_ASSERT(a_rt_pick_all_now,
              $stable(starve_thresh_i) && $past($stable(starve_thresh_i))
              |-> pick_q[POOL_ALL] == all_now, clk_i, rst_ni)
  `SHN_ASSERT(a_rt_pick_cb_now,
              $stable(starve_thresh_i) && $past($stable(starve_thresh_i))
              |-> pick_q[POOL_CB] == cb_now, clk_i, rst_ni)

  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    `SHN_ASSERT(a_rt_count_nonzero, valid_q[e] |-> entry_q[e].count != '0, clk_i, rst_ni)
    `SHN_ASSERT_NEVER(a_rt_count_wrap, ins_hit[e] && !take[e] && entry_q[e].count == '1, clk_i,
                      rst_ni)
    `SHN_ASSERT(a_rt_starve_next,
                valid_q[e] && $past(valid_q[e]) && !$past(take[e]) && $stable(starve_thresh_i)
                && $past($stable(starve_thresh_i)) |-> $past(starve_next_q[e]) == starving_now[e],
                clk_i, rst_ni)
  end

endmodule
