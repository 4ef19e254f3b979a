// Far-atomic ALU on one 32-byte beat
//
// The first stage checks size and alignment and shifts the old value, the operand and the swap
// value down to byte 0. The second stage computes the new value and shifts it back into the beat.
// An illegal request leaves the beat as it was and reports legal_o low.
module shn_atomic_alu
  import shn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        in_valid_i,
    input  shn_req_op_e                 in_opcode_i,
    input  shn_atomic_op_e              in_aop_i,
    input  logic           [       2:0] in_size_i,
    input  logic           [       4:0] in_offset_i,
    input  logic           [DATA_W-1:0] in_mem_i,
    input  logic           [DATA_W-1:0] in_opnd_i,
    output logic                        out_valid_o,
    output logic           [DATA_W-1:0] out_data_o,
    output logic           [  BE_W-1:0] out_be_o,
    output logic                        out_legal_o
);

  `include "shn_assert.svh"

  localparam int unsigned CMP_W = 128;

  // Stage 1
  logic                        s1_valid_q;
  logic                        s1_compare_q;
  logic                        s1_swap_q;
  logic                        s1_legal_q;
  shn_atomic_op_e              s1_aop_q;
  logic           [       2:0] s1_size_q;
  logic           [       4:0] s1_offset_q;
  logic           [DATA_W-1:0] s1_mem_q;
  logic           [ CMP_W-1:0] s1_old_q;
  logic           [ CMP_W-1:0] s1_opnd_q;
  logic           [ CMP_W-1:0] s1_swap_val_q;

  logic                        compare;
  logic                        legal;
  logic           [       4:0] half_offset;
  logic           [       4:0] swap_offset;
  logic           [       4:0] align_mask;

  assign compare = (in_opcode_i == REQ_ATOMIC_COMPARE);

  // Compare data is half of 2^size bytes, aligned to its own size
  always_comb begin
    half_offset = '0;
    align_mask  = '0;
    if (compare) begin
      unique case (in_size_i)
        3'd1: begin
          half_offset = 5'd1;
          align_mask  = 5'h00;
        end
        3'd2: begin
          half_offset = 5'd2;
          align_mask  = 5'h01;
        end
        3'd3: begin
          half_offset = 5'd4;
          align_mask  = 5'h03;
        end
        3'd4: begin
          half_offset = 5'd8;
          align_mask  = 5'h07;
        end
        3'd5: begin
          half_offset = 5'd16;
          align_mask  = 5'h0F;
        end
        default: ;
      endcase
      legal = (in_size_i inside {[3'd1 : 3'd5]}) && ((in_offset_i & align_mask) == '0);
    end else begin
      align_mask = 5'((1 << in_size_i) - 1);
      legal = (in_size_i <= 3'd3) && ((in_offset_i & align_mask) == '0)
           && ((in_opcode_i == REQ_ATOMIC_SWAP) || (in_aop_i <= AOP_UMIN));
    end
    swap_offset = in_offset_i ^ half_offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_compare_q  <= compare;
      s1_swap_q     <= (in_opcode_i == REQ_ATOMIC_SWAP);
      s1_legal_q    <= legal;
      s1_aop_q      <= in_aop_i;
      s1_size_q     <= in_size_i;
      s1_offset_q   <= in_offset_i;
      s1_mem_q      <= in_mem_i;
      s1_old_q      <= CMP_W'(in_mem_i >> (8 * in_offset_i));
      s1_opnd_q     <= CMP_W'(in_opnd_i >> (8 * in_offset_i));
      s1_swap_val_q <= CMP_W'(in_opnd_i >> (8 * swap_offset));
    end
  end

  // Stage 2
  logic [        7:0] width_mask;
  logic [       63:0] value_mask;
  logic [       63:0] sign_bit;
  logic [       63:0] old_val;
  logic [       63:0] opnd_val;
  logic [       63:0] old_signed;
  logic [       63:0] opnd_signed;
  logic [       63:0] result;
  logic               equal;
  logic [CMP_W/8-1:0] half_bytes;
  logic [  CMP_W-1:0] cmp_mask;
  logic [  CMP_W-1:0] new_val;
  logic [CMP_W/8-1:0] new_bytes;
  logic [ DATA_W-1:0] placed_val;
  logic [   BE_W-1:0] placed_be;
  logic [ DATA_W-1:0] placed_mask;

  always_comb begin
    unique case (s1_size_q)
      3'd0: value_mask = 64'h0000_0000_0000_00FF;
      3'd1: value_mask = 64'h0000_0000_0000_FFFF;
      3'd2: value_mask = 64'h0000_0000_FFFF_FFFF;
      default: value_mask = '1;
    endcase
    width_mask = 8'((1 << (1 << s1_size_q[1:0])) - 1);
    sign_bit = value_mask ^ (value_mask >> 1);
    old_val = s1_old_q[63:0] & value_mask;
    opnd_val = s1_opnd_q[63:0] & value_mask;

    // Flip the sign bit so that signed order becomes unsigned order
    old_signed = old_val ^ sign_bit;
    opnd_signed = opnd_val ^ sign_bit;

    unique case (s1_aop_q)
      AOP_ADD:  result = (old_val + opnd_val) & value_mask;
      AOP_CLR:  result = old_val & ~opnd_val;
      AOP_EOR:  result = old_val ^ opnd_val;
      AOP_SET:  result = old_val | opnd_val;
      AOP_SMAX: result = (opnd_signed > old_signed) ? opnd_val : old_val;
      AOP_SMIN: result = (opnd_signed < old_signed) ? opnd_val : old_val;
      AOP_UMAX: result = (opnd_val > old_val) ? opnd_val : old_val;
      default:  result = (opnd_val < old_val) ? opnd_val : old_val;
    endcase

    // Compare-and-swap over h = 2^(size-1) bytes
    half_bytes = '0;
    for (int unsigned i = 0; i < CMP_W / 8; i++) begin
      half_bytes[i] = (i < (1 << (s1_size_q - 3'd1)));
    end
    for (int unsigned i = 0; i < CMP_W / 8; i++) begin
      cmp_mask[i*8+:8] = {8{half_bytes[i]}};
    end
    equal = ((s1_old_q ^ s1_opnd_q) & cmp_mask) == '0;

    new_val = '0;
    new_bytes = '0;
    if (s1_legal_q) begin
      if (s1_compare_q) begin
        new_val   = s1_swap_val_q;
        new_bytes = equal ? half_bytes : '0;
      end else if (s1_swap_q) begin
        new_val   = CMP_W'(opnd_val);
        new_bytes = (CMP_W / 8)'(width_mask);
      end else begin
        new_val   = CMP_W'(result);
        new_bytes = (CMP_W / 8)'(width_mask);
      end
    end

    placed_val = DATA_W'(new_val) << (8 * s1_offset_q);
    placed_be  = BE_W'(new_bytes) << s1_offset_q;
    for (int unsigned i = 0; i < BE_W; i++) begin
      placed_mask[i*8+:8] = {8{placed_be[i]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      out_data_o  <= (s1_mem_q & ~placed_mask) | (placed_val & placed_mask);
      out_be_o    <= placed_be;
      out_legal_o <= s1_legal_q;
    end
  end

  `SHN_ASSERT(
      a_in_atomic,
      in_valid_i |-> in_opcode_i inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE},
      clk_i, rst_ni)
  `SHN_ASSERT(
      a_legal_in_beat,
      s1_valid_q && s1_legal_q |-> 32'(s1_offset_q) + (32'(1) << (s1_size_q - 3'(s1_compare_q))) <= 32,
      clk_i, rst_ni)

endmodule
