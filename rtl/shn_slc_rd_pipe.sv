// One read pipeline of the SLC data array: way RAM read, syndrome, correction
//
// The issuing cycle registers the way RAM's inputs, and the RAM is read in stage 1. The row comes
// back in stage 2, where its syndromes are computed, and stage 3 corrects single-bit errors and
// marks uncorrectable words as poisoned. The pipeline never stalls, so its issuer reserves room
// for every read in flight.
module shn_slc_rd_pipe
  import shn_pkg::*;
  import shn_secded_pkg::*;
#(
    parameter type CTX_T = logic
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   iss_valid_i,
    input  logic          [         WAY_W-1:0]                     iss_way_i,
    input  logic                                                   iss_beat_i,
    input  CTX_T                                                   iss_ctx_i,
    input  shn_ecc_word_t [      SLC_WAYS-1:0][WORDS_PER_BEAT-1:0] way_rdata_i,
    output logic          [               1:0]                     inflight_o,
    output logic                                                   valid_o,
    output CTX_T                                                   ctx_o,
    output logic          [        DATA_W-1:0]                     data_o,
    output logic          [WORDS_PER_BEAT-1:0]                     poison_o,
    output logic          [WORDS_PER_BEAT-1:0]                     ce_o,
    output logic          [WORDS_PER_BEAT-1:0]                     ue_o,
    output logic          [WORDS_PER_BEAT-1:0][   SEC_CHECK_W-1:0] syndrome_o,
    output logic                                                   line_poison_o
);

  logic                                                c1_valid_q;
  CTX_T                                                c1_ctx_q;
  logic          [         WAY_W-1:0]                  c1_way_q;
  logic                                                c1_beat_q;
  logic                                                c2_valid_q;
  CTX_T                                                c2_ctx_q;
  logic          [         WAY_W-1:0]                  c2_way_q;
  logic                                                c2_beat_q;
  logic                                                c3_valid_q;
  CTX_T                                                c3_ctx_q;
  logic                                                c3_beat_q;
  shn_ecc_word_t [WORDS_PER_BEAT-1:0]                  c3_row_q;
  logic          [WORDS_PER_BEAT-1:0][SEC_CHECK_W-1:0] c3_syn_q;
  logic                                                acc_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q   <= 1'b0;
      c2_valid_q   <= 1'b0;
      c3_valid_q   <= 1'b0;
      acc_poison_q <= 1'b0;
    end else begin
      c1_valid_q <= iss_valid_i;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      if (c3_valid_q && !c3_beat_q) begin
        acc_poison_q <= |poison_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_valid_i) begin
      c1_ctx_q  <= iss_ctx_i;
      c1_way_q  <= iss_way_i;
      c1_beat_q <= iss_beat_i;
    end
    if (c1_valid_q) begin
      c2_ctx_q  <= c1_ctx_q;
      c2_way_q  <= c1_way_q;
      c2_beat_q <= c1_beat_q;
    end
    if (c2_valid_q) begin
      c3_ctx_q  <= c2_ctx_q;
      c3_beat_q <= c2_beat_q;
      c3_row_q  <= way_rdata_i[c2_way_q];
      for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
        c3_syn_q[w] <= sec_syndrome(way_rdata_i[c2_way_q][w]);
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      shn_ecc_fix_t fix;
      fix = sec_correct(c3_row_q[w], c3_syn_q[w]);
      data_o[w*WORD_W+:WORD_W] = fix.data;
      poison_o[w] = fix.poison || fix.ue;
      ce_o[w] = fix.ce;
      ue_o[w] = fix.ue;
    end
    line_poison_o = (|poison_o) || (c3_beat_q && acc_poison_q);
  end

  assign inflight_o = 2'(c1_valid_q) + 2'(c2_valid_q) + 2'(c3_valid_q);
  assign valid_o    = c3_valid_q;
  assign ctx_o      = c3_ctx_q;
  assign syndrome_o = c3_syn_q;

endmodule
