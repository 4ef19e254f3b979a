// Patrol scrubber of the SLC data array
//
// Each step asks the tag pipeline for one set, walking every set in order. The pipeline answers
// with the valid ways that no tracker locks, and the data array then reads and writes back those
// ways as one step. We start a step when the interval timer in the power controller raises
// step_due_i, and that timer runs on the free-running clock, so an idle node still scrubs.
module shn_scrubber
  import shn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 step_due_i,
    input  logic [ N_WAYGRP-1:0] grp_on_i,
    // Pipeline
    output logic                 scrub_valid_o,
    output logic [SLC_SET_W-1:0] scrub_set_o,
    input  logic                 scrub_ready_i,
    input  logic                 scrub_res_valid_i,
    input  logic [ SLC_WAYS-1:0] scrub_res_ways_i,
    // Data array engine
    output logic                 step_valid_o,
    output logic [SLC_SET_W-1:0] step_set_o,
    output logic [ SLC_WAYS-1:0] step_ways_o,
    input  logic                 step_ready_i,
    input  logic                 step_done_i,
    output logic                 active_o,
    output logic                 busy_o
);

  `include "shn_assert.svh"

  typedef enum logic [2:0] {
    SCR_WAIT,
    SCR_ASK,
    SCR_RESULT,
    SCR_STEP,
    SCR_RUN
  } scr_state_e;

  scr_state_e                 state_q;
  scr_state_e                 state_d;
  logic       [SLC_SET_W-1:0] set_q;
  logic       [SLC_SET_W-1:0] set_d;
  logic       [ SLC_WAYS-1:0] ways_q;
  logic       [ SLC_WAYS-1:0] ways_d;
  logic       [ SLC_WAYS-1:0] way_on;

  always_comb begin
    for (int unsigned w = 0; w < SLC_WAYS; w++) begin
      way_on[w] = grp_on_i[w/WAYS_PER_GRP];
    end
  end

  always_comb begin
    state_d = state_q;
    set_d   = set_q;
    ways_d  = ways_q;
    unique case (state_q)
      SCR_WAIT: begin
        if (step_due_i) begin
          state_d = SCR_ASK;
        end
      end
      SCR_ASK: begin
        if (scrub_ready_i) begin
          state_d = SCR_RESULT;
        end
      end
      SCR_RESULT: begin
        if (scrub_res_valid_i) begin
          ways_d = scrub_res_ways_i & way_on;
          if ((scrub_res_ways_i & way_on) == '0) begin
            set_d   = set_q + 1'b1;
            state_d = SCR_WAIT;
          end else begin
            state_d = SCR_STEP;
          end
        end
      end
      SCR_STEP: begin
        if (step_ready_i) begin
          state_d = SCR_RUN;
        end
      end
      SCR_RUN: begin
        if (step_done_i) begin
          set_d   = set_q + 1'b1;
          state_d = SCR_WAIT;
        end
      end
      default: state_d = SCR_WAIT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SCR_WAIT;
      set_q   <= '0;
      ways_q  <= '0;
    end else begin
      state_q <= state_d;
      set_q   <= set_d;
      ways_q  <= ways_d;
    end
  end

  assign scrub_valid_o = (state_q == SCR_ASK);
  assign scrub_set_o   = set_q;
  assign step_valid_o  = (state_q == SCR_STEP);
  assign step_set_o    = set_q;
  assign step_ways_o   = ways_q;
  assign active_o      = (state_q inside {SCR_RESULT, SCR_STEP, SCR_RUN});

  assign busy_o        = (state_q != SCR_WAIT);

  `SHN_ASSERT_HANDSHAKE(a_scrub_req_stable, scrub_valid_o, scrub_ready_i, scrub_set_o, clk_i,
                        rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_scrub_step_stable, step_valid_o, step_ready_i, {step_set_o, step_ways_o},
                        clk_i, rst_ni)
  `SHN_ASSERT(a_scrub_res_expected, scrub_res_valid_i |-> state_q == SCR_RESULT, clk_i, rst_ni)
  `SHN_ASSERT(a_scrub_done_expected, step_done_i |-> state_q == SCR_RUN, clk_i, rst_ni)

endmodule
