// SECDED code of the SLC data array words
//
// Each stored word is 64 data bits plus the poison bit, protected together by an extended Hamming
// code: seven check bits at the power-of-two positions 1..64 of a 72-bit codeword and one overall
// parity bit. The poison bit is the 65th data bit of the code, so a flipped poison bit is corrected
// like any data bit and a poisoned word stays poisoned through a single-bit error.
package shn_secded_pkg;

  localparam int unsigned SEC_DATA_W = 65;
  localparam int unsigned SEC_CHECK_W = 8;
  localparam int unsigned SEC_HAM_W = 7;
  localparam int unsigned SEC_CODE_W = SEC_DATA_W + SEC_CHECK_W;

  // Stored word, check bits in the top bits of the row slice
  typedef struct packed {
    logic [SEC_CHECK_W-1:0] check;
    logic                   poison;
    logic [63:0]            data;
  } shn_ecc_word_t;

  typedef struct packed {
    logic [63:0] data;
    logic        poison;
    logic        ce;
    logic        ue;
  } shn_ecc_fix_t;

  // Codeword position (1..72) of each data bit, skipping powers of two
  function automatic logic [SEC_HAM_W-1:0] sec_pos(input int unsigned bit_idx);
    logic [SEC_HAM_W-1:0] pos;
    int unsigned seen;
    pos  = 0;
    seen = 0;
    for (int unsigned p = 3; p <= 72; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (seen == bit_idx) begin
          pos = SEC_HAM_W'(p);
        end
        seen++;
      end
    end
    return pos;
  endfunction

  function automatic logic [SEC_CHECK_W-1:0] sec_encode(input logic [SEC_DATA_W-1:0] value);
    logic [SEC_HAM_W-1:0] ham;
    logic [SEC_HAM_W-1:0] pos;
    ham = '0;
    for (int unsigned i = 0; i < SEC_DATA_W; i++) begin
      pos = sec_pos(i);
      for (int unsigned j = 0; j < SEC_HAM_W; j++) begin
        if (pos[j]) begin
          ham[j] = ham[j] ^ value[i];
        end
      end
    end
    return {(^value) ^ (^ham), ham};
  endfunction

  // Syndrome: {overall parity, Hamming syndrome}
  function automatic logic [SEC_CHECK_W-1:0] sec_syndrome(input shn_ecc_word_t word);
    logic [SEC_DATA_W-1:0] value;
    logic [ SEC_HAM_W-1:0] ham;
    logic [ SEC_HAM_W-1:0] pos;
    value = {word.poison, word.data};
    ham   = word.check[SEC_HAM_W-1:0];
    for (int unsigned i = 0; i < SEC_DATA_W; i++) begin
      pos = sec_pos(i);
      for (int unsigned j = 0; j < SEC_HAM_W; j++) begin
        if (pos[j]) begin
          ham[j] = ham[j] ^ value[i];
        end
      end
    end
    return {(^value) ^ (^word.check), ham};
  endfunction

  // The check bits of the word are already folded into the syndrome
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic shn_ecc_fix_t sec_correct(input shn_ecc_word_t word,
                                               input logic [SEC_CHECK_W-1:0] syndrome);
    shn_ecc_fix_t fix;
    logic [SEC_DATA_W-1:0] value;
    logic parity;
    logic [SEC_HAM_W-1:0] ham;
    logic hit;
    value  = {word.poison, word.data};
    parity = syndrome[SEC_CHECK_W-1];
    ham    = syndrome[SEC_HAM_W-1:0];
    hit    = 1'b0;
    if (parity) begin
      for (int unsigned i = 0; i < SEC_DATA_W; i++) begin
        if (ham == sec_pos(i)) begin
          value[i] = ~value[i];
          hit = 1'b1;
        end
      end
    end
    fix.data   = value[63:0];
    fix.poison = value[64];
    // An odd error count with a syndrome beyond position 72 is not a single-bit error
    fix.ce     = parity && (hit || ((ham & (ham - 1'b1)) == '0));
    fix.ue     = (!parity && (ham != '0)) || (parity && !fix.ce);
    return fix;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
