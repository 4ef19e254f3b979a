// Far-atomic ALU on one 32-byte beat
//
// We shift the old value, the operand and the swap value down to byte 0 in the first stage, work
// the low and high 32-bit halves of the 64-bit arithmetic in the next two, and shift the new value
// back into the beat in the last, so that no stage holds more than one 32-bit carry chain. The
// pipeline takes a request every cycle. An illegal request leaves the beat and its poison as they
// were and reports legal_o low.
module shn_atomic_alu
  import shn_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                in_valid_i,
    input  shn_req_op_e                         in_opcode_i,
    input  shn_atomic_op_e                      in_aop_i,
    input  logic           [               2:0] in_size_i,
    input  logic           [               4:0] in_offset_i,
    input  logic           [        DATA_W-1:0] in_mem_i,
    input  logic           [WORDS_PER_BEAT-1:0] in_mem_poison_i,
    input  logic           [        DATA_W-1:0] in_opnd_i,
    input  logic           [WORDS_PER_BEAT-1:0] in_opnd_poison_i,
    output logic                                out_valid_o,
    output logic           [        DATA_W-1:0] out_data_o,
    output logic           [WORDS_PER_BEAT-1:0] out_poison_o,
    output logic           [          BE_W-1:0] out_be_o,
    output logic                                out_legal_o
);

  `include "shn_assert.svh"

  localparam int unsigned CMP_W = 128;
  localparam int unsigned CMP_BYTES = CMP_W / 8;

  localparam int unsigned HALF_W = 32;

  typedef logic [WORDS_PER_BEAT-1:0] word_mask_t;

  function automatic word_mask_t words_of(input logic [BE_W-1:0] bytes);
    word_mask_t words;
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      words[w] = (bytes[w*8+:8] != '0);
    end
    return words;
  endfunction

  // Fields that ride along every stage
  typedef struct packed {
    logic              compare;
    logic              swap;
    logic              legal;
    logic              signed_order;
    shn_atomic_op_e    aop;
    logic [2:0]        size;
    logic [4:0]        offset;
    logic [DATA_W-1:0] mem;
    word_mask_t        mem_poison;
    // Bytes written on success, from byte 0
    logic [15:0]       value_bytes;
    // Words of the operand whose write data is poisoned
    word_mask_t        operand_poison;
  } carry_t;

  // Stage 1: legality, byte masks, alignment
  logic              compare;
  logic              legal;
  logic   [     5:0] width_bytes;
  logic   [    32:0] width_ones;
  logic   [    32:0] window_ones;
  logic   [BE_W-1:0] target_bytes;
  logic   [BE_W-1:0] operand_bytes;
  logic   [     4:0] swap_offset;
  carry_t            s0;

  assign compare = (in_opcode_i == REQ_ATOMIC_COMPARE);
  assign legal   = shn_atomic_legal(in_opcode_i, in_aop_i, in_size_i, {1'b0, in_offset_i});

  always_comb begin
    // Bytes written on success: n = 2^size, or the compare half h = n/2
    unique case (compare ? in_size_i - 3'd1 : in_size_i)
      3'd0: width_bytes = 6'd1;
      3'd1: width_bytes = 6'd2;
      3'd2: width_bytes = 6'd4;
      3'd3: width_bytes = 6'd8;
      3'd4: width_bytes = 6'd16;
      default: width_bytes = 6'd0;
    endcase
    width_ones = (33'd1 << width_bytes) - 33'd1;
    window_ones = (33'd1 << (compare ? 2 * width_bytes : width_bytes)) - 33'd1;
    swap_offset = in_offset_i ^ width_bytes[4:0];
    target_bytes = BE_W'(width_ones << in_offset_i);

    // A compare's operand is the whole n-byte window, compare half and swap half
    operand_bytes = compare ? BE_W'(window_ones << (in_offset_i & ~width_bytes[4:0])) : target_bytes;

    s0 = '0;
    s0.compare = compare;
    s0.swap = (in_opcode_i == REQ_ATOMIC_SWAP);
    s0.legal = legal;
    s0.signed_order = in_aop_i inside {AOP_SMAX, AOP_SMIN};
    s0.aop = in_aop_i;
    s0.size = in_size_i;
    s0.offset = in_offset_i;
    s0.mem = in_mem_i;
    s0.mem_poison = in_mem_poison_i;
    s0.value_bytes = width_ones[15:0];
    s0.operand_poison = legal ? (in_opnd_poison_i & words_of(operand_bytes)) : '0;
  end

  logic               s1_valid_q;
  carry_t             s1_q;
  logic   [CMP_W-1:0] s1_old_q;
  logic   [CMP_W-1:0] s1_opnd_q;
  logic   [CMP_W-1:0] s1_swap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_q      <= s0;
      s1_old_q  <= CMP_W'(in_mem_i >> (8 * in_offset_i));
      s1_opnd_q <= CMP_W'(in_opnd_i >> (8 * in_offset_i));
      s1_swap_q <= CMP_W'(in_opnd_i >> (8 * swap_offset));
    end
  end

  // Stage 2: operand masks, low half of the add, half-word compares
  logic [     63:0] value_mask;
  logic [     63:0] sign_bit;
  logic [     63:0] old_val;
  logic [     63:0] opnd_val;
  logic [     63:0] old_ord;
  logic [     63:0] opnd_ord;
  logic [CMP_W-1:0] cmp_mask;
  logic             equal;

  always_comb begin
    unique case (s1_q.size)
      3'd0: value_mask = 64'h0000_0000_0000_00FF;
      3'd1: value_mask = 64'h0000_0000_0000_FFFF;
      3'd2: value_mask = 64'h0000_0000_FFFF_FFFF;
      default: value_mask = '1;
    endcase
    sign_bit = value_mask ^ (value_mask >> 1);
    old_val  = s1_old_q[63:0] & value_mask;
    opnd_val = s1_opnd_q[63:0] & value_mask;

    // Flipping the sign bit turns signed order into unsigned order
    old_ord  = s1_q.signed_order ? (old_val ^ sign_bit) : old_val;
    opnd_ord = s1_q.signed_order ? (opnd_val ^ sign_bit) : opnd_val;

    for (int unsigned i = 0; i < CMP_BYTES; i++) begin
      cmp_mask[i*8+:8] = {8{s1_q.value_bytes[i]}};
    end
    equal = ((s1_old_q ^ s1_opnd_q) & cmp_mask) == '0;
  end

  logic               s2_valid_q;
  carry_t             s2_q;
  logic   [     63:0] s2_old_q;
  logic   [     63:0] s2_opnd_q;
  logic   [CMP_W-1:0] s2_swap_q;
  logic   [ HALF_W:0] s2_sum_low_q;
  logic               s2_less_low_q;
  logic               s2_more_low_q;
  logic               s2_less_high_q;
  logic               s2_more_high_q;
  logic               s2_equal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q           <= s1_q;
      s2_old_q       <= old_val;
      s2_opnd_q      <= opnd_val;
      s2_swap_q      <= s1_swap_q;
      s2_sum_low_q   <= {1'b0, old_val[HALF_W-1:0]} + {1'b0, opnd_val[HALF_W-1:0]};
      s2_less_low_q  <= opnd_ord[HALF_W-1:0] < old_ord[HALF_W-1:0];
      s2_more_low_q  <= opnd_ord[HALF_W-1:0] > old_ord[HALF_W-1:0];
      s2_less_high_q <= opnd_ord[63:HALF_W] < old_ord[63:HALF_W];
      s2_more_high_q <= opnd_ord[63:HALF_W] > old_ord[63:HALF_W];
      s2_equal_q     <= equal;
    end
  end

  // Stage 3: high half of the add, the operation, and the bytes it writes
  logic [         63:0] value_mask_s2;
  logic [   HALF_W-1:0] sum_high;
  logic                 opnd_less;
  logic                 opnd_more;
  logic [         63:0] result;
  logic [    CMP_W-1:0] new_val;
  logic [CMP_BYTES-1:0] new_bytes;

  always_comb begin
    unique case (s2_q.size)
      3'd0: value_mask_s2 = 64'h0000_0000_0000_00FF;
      3'd1: value_mask_s2 = 64'h0000_0000_0000_FFFF;
      3'd2: value_mask_s2 = 64'h0000_0000_FFFF_FFFF;
      default: value_mask_s2 = '1;
    endcase
    sum_high  = s2_old_q[63:HALF_W] + s2_opnd_q[63:HALF_W] + HALF_W'(s2_sum_low_q[HALF_W]);
    opnd_less = s2_less_high_q || (!s2_more_high_q && s2_less_low_q);
    opnd_more = s2_more_high_q || (!s2_less_high_q && s2_more_low_q);

    unique case (s2_q.aop)
      AOP_ADD: result = {sum_high, s2_sum_low_q[HALF_W-1:0]} & value_mask_s2;
      AOP_CLR: result = s2_old_q & ~s2_opnd_q;
      AOP_EOR: result = s2_old_q ^ s2_opnd_q;
      AOP_SET: result = s2_old_q | s2_opnd_q;
      AOP_SMAX, AOP_UMAX: result = opnd_more ? s2_opnd_q : s2_old_q;
      default: result = opnd_less ? s2_opnd_q : s2_old_q;
    endcase

    new_val   = '0;
    new_bytes = '0;
    if (s2_q.legal) begin
      if (s2_q.compare) begin
        new_val   = s2_swap_q;
        new_bytes = s2_equal_q ? s2_q.value_bytes : '0;
      end else if (s2_q.swap) begin
        new_val   = CMP_W'(s2_opnd_q);
        new_bytes = s2_q.value_bytes;
      end else begin
        new_val   = CMP_W'(result);
        new_bytes = s2_q.value_bytes;
      end
    end
  end

  logic                   s3_valid_q;
  // The last stage needs only the beat, its poison, the offset and the legal flag
  /* verilator lint_off UNUSEDSIGNAL */
  carry_t                 s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [    CMP_W-1:0] s3_new_val_q;
  logic   [CMP_BYTES-1:0] s3_new_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q           <= s2_q;
      s3_new_val_q   <= new_val;
      s3_new_bytes_q <= new_bytes;
    end
  end

  // Stage 4: the new value back into the beat, with its poison
  logic [DATA_W-1:0] placed_val;
  logic [  BE_W-1:0] placed_be;
  logic [DATA_W-1:0] placed_mask;

  always_comb begin
    placed_val = DATA_W'(s3_new_val_q) << (8 * s3_q.offset);
    placed_be  = BE_W'(s3_new_bytes_q) << s3_q.offset;
    for (int unsigned i = 0; i < BE_W; i++) begin
      placed_mask[i*8+:8] = {8{placed_be[i]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      out_data_o   <= (s3_q.mem & ~placed_mask) | (placed_val & placed_mask);
      // Poison stays, and poisoned operand words poison the line whatever the outcome
      out_poison_o <= s3_q.mem_poison | s3_q.operand_poison;
      out_be_o     <= placed_be;
      out_legal_o  <= s3_q.legal;
    end
  end

  `SHN_ASSERT(
      a_in_atomic,
      in_valid_i |-> in_opcode_i inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE},
      clk_i, rst_ni)
  `SHN_ASSERT(a_legal_in_beat, s3_valid_q && s3_q.legal |-> 32'(s3_q.offset) + 32'($countones
                               (s3_new_bytes_q)) <= 32, clk_i, rst_ni)
  `SHN_ASSERT(a_illegal_unchanged, out_valid_o && !out_legal_o |-> out_be_o == '0, clk_i, rst_ni)

endmodule
