// Far atomics and the exclusive monitors
//
// An atomic reads the beat of the old line that holds its operand from line_lb and the same beat of
// the write data from operand_lb, runs the pipelined ALU and writes the new beat back into line_lb.
// AtomicLoad, AtomicSwap and AtomicCompare also copy the whole old line into operand_lb, from where
// the tracker returns it as CompData. An atomic that fails the size, alignment or atomic_op check
// touches neither buffer and is reported done with illegal set. The monitors hold one line address
// per cluster.
module shn_atomics
  import shn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_valid_i,
    input  shn_atom_cmd_t                  cmd_i,
    output logic                           cmd_ready_o,
    output logic                           done_valid_o,
    output shn_atom_done_t                 done_o,
    output logic                           lb_wr_valid_o,
    output shn_lb_wr_t                     lb_wr_o,
    input  logic                           lb_wr_ready_i,
    output logic                           lb_rd_valid_o,
    output shn_lb_rd_t                     lb_rd_o,
    input  logic                           lb_rd_ready_i,
    input  shn_lb_data_t                   lb_rd_data_i,
    input  logic                           excl_valid_i,
    input  shn_excl_op_e                   excl_op_i,
    input  logic           [     CL_W-1:0] excl_cluster_i,
    input  logic           [   LINE_W-1:0] excl_line_i,
    input  logic           [   LINE_W-1:0] excl_next_line_i,
    output logic           [N_CLUSTER-1:0] excl_next_match_o,
    output logic                           busy_o
);

  `include "shn_assert.svh"

  typedef enum logic [2:0] {
    AT_IDLE,
    AT_READ,
    AT_WAIT,
    AT_ALU,
    AT_WRITE
  } at_state_e;

  // Reads and writes of one atomic, in order
  localparam logic [1:0] XF_LINE = 2'd0;
  localparam logic [1:0] XF_OPND = 2'd1;
  localparam logic [1:0] XF_OTHER = 2'd2;

  typedef struct packed {
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
    shn_resp_err_e             err;
  } beat_t;

  at_state_e                          state_q;
  shn_atom_cmd_t                      cmd_q;
  logic          [               1:0] xfer_q;
  logic          [               1:0] xfer_last;
  logic                               rd_pend_q;
  logic          [               1:0] rd_pend_xfer_q;
  beat_t                              line_q;
  // The operand comes from write data, which has no read error
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                              opnd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t                              other_q;
  beat_t                              result_q;
  logic                               beat;
  logic                               keeps_old;
  logic                               alu_in_valid;
  logic                               alu_out_valid;
  logic          [        DATA_W-1:0] alu_data;
  logic          [WORDS_PER_BEAT-1:0] alu_poison;
  logic          [          BE_W-1:0] alu_be;
  logic                               alu_legal;
  logic                               cmd_legal;
  logic                               rd_go;
  logic                               wr_go;

  assign beat = cmd_q.offset[5];
  assign keeps_old = (cmd_q.opcode != REQ_ATOMIC_STORE);
  assign xfer_last = keeps_old ? XF_OTHER : XF_OPND;
  assign cmd_ready_o = (state_q == AT_IDLE);
  assign cmd_legal = shn_atomic_legal(cmd_i.opcode, cmd_i.aop, cmd_i.size, cmd_i.offset);

  // Line-buffer reads
  always_comb begin
    lb_rd_o = '{lb: cmd_q.line_lb, beat: beat};
    unique case (xfer_q)
      XF_OPND:  lb_rd_o = '{lb: cmd_q.operand_lb, beat: beat};
      XF_OTHER: lb_rd_o = '{lb: cmd_q.line_lb, beat: !beat};
      default:  ;
    endcase
  end

  assign lb_rd_valid_o = (state_q == AT_READ);
  assign rd_go = lb_rd_valid_o && lb_rd_ready_i;

  // Line-buffer writes: the new beat, then the old line for the response
  always_comb begin
    lb_wr_o = '{
        lb: cmd_q.line_lb,
        beat: beat,
        merge: 1'b0,
        be: '1,
        data: result_q.data,
        poison: result_q.poison,
        err: result_q.err
    };
    unique case (xfer_q)
      XF_OPND:
      lb_wr_o = '{
          lb: cmd_q.operand_lb,
          beat: beat,
          merge: 1'b0,
          be: '1,
          data: line_q.data,
          poison: line_q.poison,
          err: line_q.err
      };
      XF_OTHER:
      lb_wr_o = '{
          lb: cmd_q.operand_lb,
          beat: !beat,
          merge: 1'b0,
          be: '1,
          data: other_q.data,
          poison: other_q.poison,
          err: other_q.err
      };
      default: ;
    endcase
  end

  assign lb_wr_valid_o = (state_q == AT_WRITE);
  assign wr_go = lb_wr_valid_o && lb_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= AT_IDLE;
      cmd_q          <= '0;
      xfer_q         <= XF_LINE;
      rd_pend_q      <= 1'b0;
      rd_pend_xfer_q <= XF_LINE;
      done_valid_o   <= 1'b0;
      done_o         <= '0;
    end else begin
      rd_pend_q      <= rd_go;
      rd_pend_xfer_q <= xfer_q;
      done_valid_o   <= 1'b0;
      unique case (state_q)
        AT_IDLE: begin
          if (cmd_valid_i && cmd_legal) begin
            cmd_q   <= cmd_i;
            xfer_q  <= XF_LINE;
            state_q <= AT_READ;
          end else if (cmd_valid_i) begin
            done_valid_o <= 1'b1;
            done_o       <= '{trk: cmd_i.trk, illegal: 1'b1};
          end
        end
        AT_READ: begin
          if (rd_go) begin
            xfer_q <= xfer_q + 1'b1;
            if (xfer_q == xfer_last) begin
              state_q <= AT_WAIT;
            end
          end
        end
        AT_WAIT: begin
          if (!rd_pend_q) begin
            state_q <= AT_ALU;
          end
        end
        AT_ALU: begin
          if (alu_out_valid) begin
            xfer_q  <= XF_LINE;
            state_q <= AT_WRITE;
          end
        end
        AT_WRITE: begin
          if (wr_go) begin
            xfer_q <= xfer_q + 1'b1;
            if (!keeps_old || (xfer_q == XF_OTHER)) begin
              state_q      <= AT_IDLE;
              done_valid_o <= 1'b1;
              done_o       <= '{trk: cmd_q.trk, illegal: 1'b0};
            end
          end
        end
        default: state_q <= AT_IDLE;
      endcase
    end
  end

  // Read data, one cycle after each accepted read
  beat_t rd_beat;

  assign rd_beat = '{
          data: lb_rd_data_i.data,
          poison: lb_rd_data_i.poison,
          err: lb_rd_data_i.err
      };

  always_ff @(posedge clk_i) begin
    if (rd_pend_q) begin
      unique case (rd_pend_xfer_q)
        XF_LINE: line_q <= rd_beat;
        XF_OPND: opnd_q <= rd_beat;
        default: other_q <= rd_beat;
      endcase
    end
    if (alu_out_valid) begin
      result_q <= '{data: alu_data, poison: alu_poison, err: ERR_OK};
    end
  end

  // The last read's data is in its register when the ALU starts
  assign alu_in_valid = (state_q == AT_WAIT) && !rd_pend_q;

  shn_atomic_alu u_alu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (alu_in_valid),
      .in_opcode_i     (cmd_q.opcode),
      .in_aop_i        (cmd_q.aop),
      .in_size_i       (cmd_q.size),
      .in_offset_i     (cmd_q.offset[4:0]),
      .in_mem_i        (line_q.data),
      .in_mem_poison_i (line_q.poison),
      .in_opnd_i       (opnd_q.data),
      .in_opnd_poison_i(opnd_q.poison),
      .out_valid_o     (alu_out_valid),
      .out_data_o      (alu_data),
      .out_poison_o    (alu_poison),
      .out_be_o        (alu_be),
      .out_legal_o     (alu_legal)
  );

  logic [DATA_W-1:0] alu_written;

  always_comb begin
    for (int unsigned i = 0; i < BE_W; i++) begin
      alu_written[i*8+:8] = {8{alu_be[i]}};
    end
  end

  // Exclusive monitors
  logic [N_CLUSTER-1:0]             mon_valid_q;
  logic [N_CLUSTER-1:0][LINE_W-1:0] mon_line_q;
  logic [N_CLUSTER-1:0]             mon_valid_d;
  logic [N_CLUSTER-1:0]             mon_written;
  logic [N_CLUSTER-1:0]             mon_match;
  logic [N_CLUSTER-1:0]             mon_cleared;

  always_comb begin
    for (int unsigned c = 0; c < N_CLUSTER; c++) begin
      mon_match[c] = mon_valid_q[c] && (mon_line_q[c] == excl_line_i);
    end
  end

  // Clears spare the requester's own monitor except for CleanUnique
  always_comb begin
    mon_cleared = mon_match;
    if (excl_op_i inside {EXCL_CLEAR_OTHERS, EXCL_SET_UNIQUE}) begin
      mon_cleared[excl_cluster_i] = 1'b0;
    end
  end

  always_comb begin
    mon_valid_d = mon_valid_q;
    mon_written = '0;
    if (excl_valid_i) begin
      unique case (excl_op_i)
        EXCL_SET: begin
          mon_valid_d[excl_cluster_i] = 1'b1;
          mon_written[excl_cluster_i] = 1'b1;
        end
        EXCL_CLEAR, EXCL_CLEAR_OTHERS: mon_valid_d = mon_valid_q & ~mon_cleared;
        EXCL_SET_UNIQUE: begin
          mon_valid_d = (mon_valid_q & ~mon_cleared) | (N_CLUSTER'(1) << excl_cluster_i);
          mon_written[excl_cluster_i] = 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_valid_q <= '0;
      mon_line_q  <= '0;
    end else begin
      mon_valid_q <= mon_valid_d;
      for (int unsigned c = 0; c < N_CLUSTER; c++) begin
        if (mon_written[c]) begin
          mon_line_q[c] <= excl_line_i;
        end
      end
    end
  end

  // The pipeline's pass in P1 is checked against the monitors as they will be after this cycle's
  // update, and the result is registered. The pipeline applies the next cycle's update itself, so
  // that no path runs from the operation ports to the match.
  logic                 next_same_line;
  logic [N_CLUSTER-1:0] next_match;
  logic [N_CLUSTER-1:0] next_match_q;

  assign next_same_line = (excl_line_i == excl_next_line_i);

  always_comb begin
    for (int unsigned c = 0; c < N_CLUSTER; c++) begin
      next_match[c] = mon_valid_d[c]
                    && (mon_written[c] ? next_same_line : (mon_line_q[c] == excl_next_line_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_match_q <= '0;
    end else begin
      next_match_q <= next_match;
    end
  end

  assign excl_next_match_o = next_match_q;

  assign busy_o = (state_q != AT_IDLE) || done_valid_o || rd_pend_q;

  // Checks
  `SHN_ASSERT_HANDSHAKE(a_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_rd_stable, lb_rd_valid_o, lb_rd_ready_i, lb_rd_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_wr_stable, lb_wr_valid_o, lb_wr_ready_i, lb_wr_o, clk_i, rst_ni)
  `SHN_ASSERT(
      a_cmd_atomic,
      cmd_valid_i |-> cmd_i.opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE},
      clk_i, rst_ni)
  `SHN_ASSERT(a_two_buffers, cmd_valid_i |-> cmd_i.line_lb != cmd_i.operand_lb, clk_i, rst_ni)
  // The old line is whole; an illegal request changes no byte
  `SHN_ASSERT(a_line_whole, rd_pend_q && rd_pend_xfer_q != XF_OPND |-> &lb_rd_data_i.be, clk_i,
              rst_ni)
  `SHN_ASSERT(a_alu_legal, alu_out_valid |-> alu_legal, clk_i, rst_ni)
  `SHN_ASSERT(a_alu_in_place, alu_out_valid |-> ((alu_data ^ line_q.data) & ~alu_written) == '0,
              clk_i, rst_ni)
  `SHN_ASSERT(a_alu_on_time, alu_out_valid |-> state_q == AT_ALU, clk_i, rst_ni)
  `SHN_ASSERT(a_excl_set,
              excl_valid_i && excl_op_i inside {EXCL_SET, EXCL_SET_UNIQUE} |=> mon_valid_q[$past
              (excl_cluster_i)], clk_i, rst_ni)
  `SHN_ASSERT(a_excl_cleared, excl_valid_i && excl_op_i == EXCL_CLEAR |=> !(|mon_match) || $past
                              (excl_line_i) != excl_line_i, clk_i, rst_ni)
  `SHN_ASSERT(
      a_excl_spared,
      excl_valid_i && excl_op_i == EXCL_CLEAR_OTHERS && mon_match[excl_cluster_i] |=> mon_valid_q[$past
      (excl_cluster_i)], clk_i, rst_ni)
  `SHN_ASSERT(a_excl_next_match, excl_line_i == $past(excl_next_line_i) |-> mon_match
                                 == excl_next_match_o, clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_excl_op_known, excl_valid_i && (excl_op_i > EXCL_SET_UNIQUE), clk_i, rst_ni)

endmodule
