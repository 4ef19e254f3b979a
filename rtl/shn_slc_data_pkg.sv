// Types and helpers shared by the SLC data array's modules
package shn_slc_data_pkg;
  import shn_pkg::*;
  import shn_secded_pkg::*;

  localparam int unsigned SLC_RAMS = SLC_WAYS;
  localparam int unsigned RAM_W = WAY_W;
  localparam int unsigned ROWS = SLC_SETS * BEATS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned FIX_DEPTH = 4;
  localparam int unsigned RAMS_PER_GRP_W = $clog2(WAYS_PER_GRP);

  typedef shn_ecc_word_t [WORDS_PER_BEAT-1:0] ram_row_t;

  typedef enum logic [1:0] {
    DEST_OUT,
    DEST_LB,
    DEST_SCRUB
  } rd_dest_e;

  // One beat read travelling down a read path
  typedef struct packed {
    rd_dest_e             dest;
    logic                 fix_en;
    logic [1:0]           seq;
    logic                 last;
    logic [TRK_W-1:0]     trk;
    shn_da_op_e           op;
    logic [SLC_SET_W-1:0] set;
    logic [WAY_W-1:0]     way;
    logic [RAM_W-1:0]     ram;
    logic                 beat;
    logic [LB_W-1:0]      lb;
    logic [LINE_W-1:0]    line;
    logic [NID_W-1:0]     tgt_id;
    logic [TXN_W-1:0]     txn_id;
    logic [QOS_W-1:0]     qos;
    shn_resp_t            resp;
    shn_resp_err_e        resp_err;
  } rd_ctx_t;

  // A corrected or poisoned beat on its way back to its row
  typedef struct packed {
    logic [RAM_W-1:0]          ram;
    logic [ROW_W-1:0]          row;
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
  } fix_t;

  typedef struct packed {
    logic             valid;
    logic [TRK_W-1:0] trk;
    shn_da_op_e       op;
    logic [WAY_W-1:0] way;
    logic             poison;
  } done_ent_t;

  // Only the low set bits and the group bits take part
  /* verilator lint_off UNUSEDSIGNAL */
  // Way w of set s is stored in RAM (w + s) mod 4 of its way group
  function automatic logic [RAM_W-1:0] ram_of(input logic [SLC_SET_W-1:0] set,
                                              input logic [WAY_W-1:0] way);
    logic [RAMS_PER_GRP_W-1:0] slot;
    slot = way[RAMS_PER_GRP_W-1:0] + RAMS_PER_GRP_W'(set);
    return {way[WAY_W-1:RAMS_PER_GRP_W], slot};
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [SLC_SET_W-1:0] set, input logic beat);
    return {set, beat};
  endfunction

  function automatic logic [N_WAYGRP-1:0] grp_of(input logic [WAY_W-1:0] way);
    return N_WAYGRP'(1) << way[WAY_W-1:RAMS_PER_GRP_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ram_row_t encode_row(input logic [DATA_W-1:0] data,
                                          input logic [WORDS_PER_BEAT-1:0] poison);
    ram_row_t row;
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      row[w].data   = data[w*WORD_W+:WORD_W];
      row[w].poison = poison[w];
      row[w].check  = sec_encode({poison[w], data[w*WORD_W+:WORD_W]});
    end
    return row;
  endfunction

endpackage
