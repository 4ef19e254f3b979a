// One read path of the SLC data array: RAM read, syndrome, correction
//
// The issuing cycle registers the RAM's inputs, and the RAM is read in stage 1. The row comes
// back in stage 2, where its syndromes are computed, single-bit errors are corrected and
// uncorrectable words are marked as poisoned. The pipeline never stalls, so its issuer reserves
// room for every read in flight.
module shn_slc_rd_pipe
  import shn_pkg::*;
  import shn_secded_pkg::*;
#(
    parameter type CTX_T = logic
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   iss_valid_i,
    input  logic          [         WAY_W-1:0]                     iss_ram_i,
    input  logic                                                   iss_beat_i,
    input  CTX_T                                                   iss_ctx_i,
    input  shn_ecc_word_t [      SLC_WAYS-1:0][WORDS_PER_BEAT-1:0] ram_rdata_i,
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

  logic             c1_valid_q;
  CTX_T             c1_ctx_q;
  logic [WAY_W-1:0] c1_ram_q;
  logic             c1_beat_q;
  logic             c2_valid_q;
  CTX_T             c2_ctx_q;
  logic [WAY_W-1:0] c2_ram_q;
  logic             c2_beat_q;
  logic             acc_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q   <= 1'b0;
      c2_valid_q   <= 1'b0;
      acc_poison_q <= 1'b0;
    end else begin
      c1_valid_q <= iss_valid_i;
      c2_valid_q <= c1_valid_q;
      if (c2_valid_q && !c2_beat_q) begin
        acc_poison_q <= |poison_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_valid_i) begin
      c1_ctx_q  <= iss_ctx_i;
      c1_ram_q  <= iss_ram_i;
      c1_beat_q <= iss_beat_i;
    end
    if (c1_valid_q) begin
      c2_ctx_q  <= c1_ctx_q;
      c2_ram_q  <= c1_ram_q;
      c2_beat_q <= c1_beat_q;
    end
  end

  // Syndrome and correction straight from the RAM
  always_comb begin
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      shn_ecc_fix_t fix;
      syndrome_o[w] = sec_syndrome(ram_rdata_i[c2_ram_q][w]);
      fix = sec_correct(ram_rdata_i[c2_ram_q][w], syndrome_o[w]);
      data_o[w*WORD_W+:WORD_W] = fix.data;
      poison_o[w] = fix.poison || fix.ue;
      ce_o[w] = fix.ce;
      ue_o[w] = fix.ue;
    end
    line_poison_o = (|poison_o) || (c2_beat_q && acc_poison_q);
  end

  assign inflight_o = 2'(c1_valid_q) + 2'(c2_valid_q);
  assign valid_o    = c2_valid_q;
  assign ctx_o      = c2_ctx_q;

endmodule
