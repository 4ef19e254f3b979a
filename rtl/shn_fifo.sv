// Flop FIFO with valid/ready on both sides
//
// The oldest entry sits in its own register, so pop_data_o comes straight from a flop and not
// through a DEPTH-way multiplexer; the other DEPTH-1 entries form a ring behind it. A push
// into an empty FIFO, or into one whose head leaves with an empty ring, goes to the head.
module shn_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_valid_i,
    input  T                 push_data_i,
    output logic             push_ready_o,
    output logic             pop_valid_o,
    output T                 pop_data_o,
    input  logic             pop_ready_i,
    output logic [CNT_W-1:0] count_o
);

  `include "shn_assert.svh"

  localparam int unsigned RING = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int unsigned PTR_W = (RING > 1) ? $clog2(RING) : 1;

  T                 head_q;
  T                 ring_q     [RING];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             pop;
  logic             ring_empty;
  logic             to_head;
  logic             to_ring;
  logic             from_ring;

  assign push_ready_o = (count_q != CNT_W'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = head_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // Where the push goes and whether the head refills from the ring. A push into a FIFO that is
  // not empty is written into the ring whether or not the head leaves, so that pop_ready_i,
  // which often comes late, reaches only the head and the pointers. When the push goes to the
  // head instead, the write pointer stays and the ring entry is free again.
  assign ring_empty = (count_q <= CNT_W'(1));
  assign to_head = push && (!pop_valid_o || (pop && ring_empty));
  assign to_ring = push && !to_head;
  assign from_ring = pop && !ring_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (to_ring) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(RING - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (from_ring) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(RING - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // The ring need not have 2^n entries, so its read names each entry and never passes the end
  T ring_head;

  always_comb begin
    ring_head = ring_q[0];
    for (int unsigned i = 1; i < RING; i++) begin
      if (rd_ptr_q == PTR_W'(i)) begin
        ring_head = ring_q[i];
      end
    end
  end

  // Payload storage needs no reset. Free entries take push_data_i in every cycle, whether or not
  // it is pushed, so that the late push_valid_i reaches only the count and the pointers and not
  // the enables of every payload flop. The head is free when the FIFO is empty or when it leaves
  // with an empty ring, and the entry at the write pointer is free whenever the ring is not full.
  logic head_free;
  logic ring_free;

  assign head_free = !pop_valid_o || (pop && ring_empty);
  assign ring_free = (count_q < CNT_W'(DEPTH)) && pop_valid_o;

  always_ff @(posedge clk_i) begin
    if (head_free) begin
      head_q <= push_data_i;
    end else if (from_ring) begin
      head_q <= ring_head;
    end
    if (ring_free) begin
      ring_q[wr_ptr_q] <= push_data_i;
    end
  end

  `SHN_ASSERT(a_fifo_count_range, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_fifo_ring_single, (DEPTH == 1) && to_ring, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_fifo_pop_stable, pop_valid_o, pop_ready_i, pop_data_o, clk_i, rst_ni)

endmodule
