// Retried requests waiting for a protocol credit, and the choice of the next PCrdGrant.
// An entry counts the waiters of one requester, QoS class and credit type. A grant
// goes to the oldest entry of the highest class that has a tracker of its type, except
// that entries not granted for more than the starvation threshold go first. A granted
// entry with waiters left moves behind the others of its class, which gives round robin.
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

  typedef struct packed {
    logic [NID_W-1:0] src;
    logic [QOS_W-1:0] qos;
    shn_pcrd_e        pcrd;
    logic [CNT_W-1:0] count;
    logic [AGE_W-1:0] age;
  } entry_t;

  logic   [ENTRIES-1:0] valid_q;
  entry_t [ENTRIES-1:0] entry_q;

  // Insert: the matching entry, else the first free one
  logic   [ENTRIES-1:0] match;
  logic   [ENTRIES-1:0] free_first;
  logic   [ENTRIES-1:0] ins_new;
  logic   [ENTRIES-1:0] ins_hit;
  logic                 ins;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      match[e] = valid_q[e] && entry_q[e].src == ins_src_i && entry_q[e].qos == ins_qos_i
          && entry_q[e].pcrd == ins_type_i;
    end
  end

  assign free_first = ~valid_q & (valid_q + 1'b1);
  assign ins_ready_o = (match != '0) || (free_first != '0);
  assign ins = ins_valid_i && ins_ready_o;
  assign ins_hit = ins ? match : '0;
  assign ins_new = (ins && match == '0) ? free_first : '0;

  // Grant choice
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] starving;
  logic [  N_QOS-1:0] class_waiting;
  logic [  QOS_W-1:0] top_class;
  logic [ENTRIES-1:0] candidates;
  logic [ENTRIES-1:0] gnt;
  logic [ENTRIES-1:0] take;
  logic [ENTRIES-1:0] requeue;

  always_comb begin
    class_waiting = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      eligible[e] = valid_q[e] && ((entry_q[e].pcrd == PCRD_COPY_BACK) ? cb_avail_i : gen_avail_i);
      starving[e] = eligible[e] && (entry_q[e].age > starve_thresh_i);
      if (eligible[e]) begin
        class_waiting[entry_q[e].qos] = 1'b1;
      end
    end

    top_class = '0;
    for (int unsigned q = 0; q < N_QOS; q++) begin
      if (class_waiting[q]) begin
        top_class = QOS_W'(q);
      end
    end

    for (int unsigned e = 0; e < ENTRIES; e++) begin
      candidates[e] = (starving != '0) ? starving[e] : eligible[e] && entry_q[e].qos == top_class;
    end
  end

  logic [ENTRIES-1:0][ENTRIES-1:0] unused_order;

  shn_age_matrix #(
      .N(ENTRIES)
  ) u_order (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enter_i (ins_new | requeue),
      .req_i   (candidates),
      .oldest_o(gnt),
      .older_o (unused_order)
  );

  always_comb begin
    gnt_src_o  = '0;
    gnt_qos_o  = '0;
    gnt_type_o = PCRD_GENERAL;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (gnt[e]) begin
        gnt_src_o  = entry_q[e].src;
        gnt_qos_o  = entry_q[e].qos;
        gnt_type_o = entry_q[e].pcrd;
      end
    end
  end

  assign gnt_valid_o = (gnt != '0);
  assign take = gnt_take_i ? gnt : '0;
  assign waiting_o = (valid_q != '0);

  // Waiters by credit type
  always_comb begin
    wait_gen_o = 1'b0;
    wait_cb_o  = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && entry_q[e].pcrd == PCRD_COPY_BACK) begin
        wait_cb_o = 1'b1;
      end
      if (valid_q[e] && entry_q[e].pcrd != PCRD_COPY_BACK) begin
        wait_gen_o = 1'b1;
      end
    end
  end

  // A granted entry with waiters left goes to the back of the order
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      requeue[e] = take[e] && (entry_q[e].count != CNT_W'(1) || ins_hit[e]);
    end
  end

  // Entry update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      entry_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (ins_new[e]) begin
          valid_q[e]       <= 1'b1;
          entry_q[e].src   <= ins_src_i;
          entry_q[e].qos   <= ins_qos_i;
          entry_q[e].pcrd  <= ins_type_i;
          entry_q[e].count <= CNT_W'(1);
          entry_q[e].age   <= '0;
        end else if (valid_q[e]) begin
          if (take[e] && !requeue[e]) begin
            valid_q[e] <= 1'b0;
          end
          entry_q[e].count <= entry_q[e].count + CNT_W'(ins_hit[e]) - CNT_W'(take[e]);
          if (take[e]) begin
            entry_q[e].age <= '0;
          end else if (entry_q[e].age != '1) begin
            entry_q[e].age <= entry_q[e].age + 1'b1;
          end
        end
      end
    end
  end

  `SHN_ASSERT(a_rt_take_valid, gnt_take_i |-> gnt_valid_o, clk_i, rst_ni)
  `SHN_ASSERT(a_rt_one_match, $onehot0(match), clk_i, rst_ni)
  `SHN_ASSERT(a_rt_gnt_onehot, $onehot0(gnt), clk_i, rst_ni)

  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    `SHN_ASSERT(a_rt_count_nonzero, valid_q[e] |-> entry_q[e].count != '0, clk_i, rst_ni)
    `SHN_ASSERT_NEVER(a_rt_count_wrap, ins_hit[e] && !take[e] && entry_q[e].count == '1, clk_i,
                      rst_ni)
  end

endmodule
