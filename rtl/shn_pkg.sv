// Shared types of the Serchio-HNF home node
package shn_pkg;

  // Sizes
`ifdef SHN_FORMAL_SMALL
  localparam int unsigned PA_W = 9;
`else
  localparam int unsigned PA_W = 48;
`endif
  localparam int unsigned LINE_OFS_W = 6;
  localparam int unsigned LINE_W = PA_W - LINE_OFS_W;
  localparam int unsigned NID_W = 7;
  localparam int unsigned TXN_W = 8;
  localparam int unsigned QOS_W = 4;
  localparam int unsigned PART_W = 6;
  localparam int unsigned N_PART = 64;
  localparam int unsigned N_CLUSTER = 32;
  localparam int unsigned CL_W = 5;
  localparam int unsigned N_MEM = 8;
  localparam int unsigned MEM_W = 3;

  // Proofs run with SHN_FORMAL_SMALL, which shrinks addresses, sets and the tracker pool
`ifdef SHN_FORMAL_SMALL
  localparam int unsigned N_TRK = 4;
  localparam int unsigned TRK_W = 2;
  localparam int unsigned N_RSV_TRK = 1;
`else
  localparam int unsigned N_TRK = 64;
  localparam int unsigned TRK_W = 6;
  localparam int unsigned N_RSV_TRK = 4;
`endif
  localparam int unsigned N_LB = 32;
  localparam int unsigned LB_W = 5;
  localparam int unsigned N_WBQ = 16;
  localparam int unsigned WBQ_W = 4;

  // The layout run builds with SHN_SMALL_ARRAYS, which keeps every width rule
  // and shrinks only the set counts.
`ifdef SHN_FORMAL_SMALL
  localparam int unsigned SLC_SETS = 2;
  localparam int unsigned SF_SETS = 2;
`elsif SHN_SMALL_ARRAYS
  localparam int unsigned SLC_SETS = 64;
  localparam int unsigned SF_SETS = 128;
`else
  localparam int unsigned SLC_SETS = 2048;
  localparam int unsigned SF_SETS = 4096;
`endif
  localparam int unsigned SLC_SET_W = $clog2(SLC_SETS);
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SLC_TAG_W = LINE_W - SLC_SET_W;
  localparam int unsigned SF_TAG_W = LINE_W - SF_SET_W;
  localparam int unsigned SLC_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned N_WAYGRP = 4;
  localparam int unsigned WAYS_PER_GRP = 4;
  localparam int unsigned SLC_BANKS = 8;
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned SF_BANKS = 16;

  localparam int unsigned DATA_W = 256;
  localparam int unsigned BE_W = DATA_W / 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BEAT = DATA_W / WORD_W;
  localparam int unsigned BEATS = 2;

  localparam int unsigned N_EVT_CNT = 8;
  localparam int unsigned EVT_SEL_W = 6;

  // Array entries, one set a RAM row
  typedef struct packed {
    logic                 valid;
    logic                 dirty;
    logic [SLC_TAG_W-1:0] tag;
    logic [PART_W-1:0]    part_id;
    logic [1:0]           rrip;
  } shn_tag_entry_t;

  typedef struct packed {
    logic                 valid;
    logic [SF_TAG_W-1:0]  tag;
    logic [N_CLUSTER-1:0] presence;
    logic                 unique_flag;
    logic                 nru;
  } shn_sf_entry_t;

  typedef shn_tag_entry_t [SLC_WAYS-1:0] shn_tag_row_t;
  typedef shn_sf_entry_t [SF_WAYS-1:0] shn_sf_row_t;

  // Link credits granted by each inbound buffer after reset
  localparam int unsigned REQ_RX_DEPTH = 8;
  localparam int unsigned RSP_RX_DEPTH = 8;
  localparam int unsigned DAT_RX_DEPTH = 8;
  localparam int unsigned MEM_RSP_RX_DEPTH = 8;
  localparam int unsigned MEM_DAT_RX_DEPTH = 8;
  localparam int unsigned LCRD_MAX = 15;

  // Request opcodes
  typedef enum logic [5:0] {
    REQ_LCRD_RETURN             = 6'h00,
    REQ_READ_SHARED             = 6'h01,
    REQ_READ_CLEAN              = 6'h02,
    REQ_READ_ONCE               = 6'h03,
    REQ_READ_NO_SNP             = 6'h04,
    REQ_READ_UNIQUE             = 6'h05,
    REQ_CLEAN_SHARED            = 6'h06,
    REQ_CLEAN_INVALID           = 6'h07,
    REQ_MAKE_INVALID            = 6'h08,
    REQ_CLEAN_UNIQUE            = 6'h09,
    REQ_MAKE_UNIQUE             = 6'h0A,
    REQ_EVICT                   = 6'h0B,
    REQ_WRITE_EVICT_FULL        = 6'h0C,
    REQ_WRITE_CLEAN_FULL        = 6'h0D,
    REQ_WRITE_BACK_FULL         = 6'h0E,
    REQ_WRITE_BACK_PTL          = 6'h0F,
    REQ_WRITE_UNIQUE_FULL       = 6'h10,
    REQ_WRITE_UNIQUE_PTL        = 6'h11,
    REQ_WRITE_UNIQUE_FULL_STASH = 6'h12,
    REQ_WRITE_UNIQUE_PTL_STASH  = 6'h13,
    REQ_WRITE_NO_SNP_FULL       = 6'h14,
    REQ_WRITE_NO_SNP_PTL        = 6'h15,
    REQ_ATOMIC_STORE            = 6'h18,
    REQ_ATOMIC_LOAD             = 6'h19,
    REQ_ATOMIC_SWAP             = 6'h1A,
    REQ_ATOMIC_COMPARE          = 6'h1B
  } shn_req_op_e;

  // Response opcodes
  typedef enum logic [3:0] {
    RSP_LCRD_RETURN    = 4'h0,
    RSP_SNP_RESP       = 4'h1,
    RSP_COMP_ACK       = 4'h2,
    RSP_RETRY_ACK      = 4'h3,
    RSP_COMP           = 4'h4,
    RSP_COMP_DBID      = 4'h5,
    RSP_DBID           = 4'h6,
    RSP_PCRD_GRANT     = 4'h7,
    RSP_READ_RECEIPT   = 4'h8,
    RSP_SNP_RESP_FWDED = 4'h9
  } shn_rsp_op_e;

  // Snoop opcodes
  typedef enum logic [3:0] {
    SNP_LCRD_RETURN   = 4'h0,
    SNP_SHARED        = 4'h1,
    SNP_CLEAN         = 4'h2,
    SNP_ONCE          = 4'h3,
    SNP_UNIQUE        = 4'h4,
    SNP_CLEAN_SHARED  = 4'h5,
    SNP_CLEAN_INVALID = 4'h6,
    SNP_MAKE_INVALID  = 4'h7,
    SNP_SHARED_FWD    = 4'h8,
    SNP_UNIQUE_FWD    = 4'h9,
    SNP_STASH         = 4'hA
  } shn_snp_op_e;

  // Data opcodes
  typedef enum logic [2:0] {
    DAT_LCRD_RETURN         = 3'h0,
    DAT_COMP_DATA           = 3'h1,
    DAT_COPY_BACK_WR        = 3'h2,
    DAT_NON_COPY_BACK_WR    = 3'h3,
    DAT_SNP_RESP_DATA       = 3'h4,
    DAT_SNP_RESP_DATA_FWDED = 3'h5,
    DAT_WRITE_DATA_CANCEL   = 3'h6
  } shn_dat_op_e;

  // Cache states as seen in the resp field: {passed dirty, state}
  typedef enum logic [1:0] {
    ST_I  = 2'd0,
    ST_SC = 2'd1,
    ST_UC = 2'd2,
    ST_UD = 2'd3
  } shn_state_e;

  typedef struct packed {
    logic       pass_dirty;
    shn_state_e state;
  } shn_resp_t;

  typedef enum logic [1:0] {
    ERR_OK    = 2'd0,
    ERR_EXOK  = 2'd1,
    ERR_DERR  = 2'd2,
    ERR_NDERR = 2'd3
  } shn_resp_err_e;

  typedef enum logic [1:0] {
    PCRD_GENERAL   = 2'd0,
    PCRD_COPY_BACK = 2'd1
  } shn_pcrd_e;

  typedef enum logic [3:0] {
    AOP_ADD  = 4'h0,
    AOP_CLR  = 4'h1,
    AOP_EOR  = 4'h2,
    AOP_SET  = 4'h3,
    AOP_SMAX = 4'h4,
    AOP_SMIN = 4'h5,
    AOP_UMAX = 4'h6,
    AOP_UMIN = 4'h7
  } shn_atomic_op_e;

  // Flits
  typedef struct packed {
    logic [QOS_W-1:0]  qos;
    logic [NID_W-1:0]  tgt_id;
    logic [NID_W-1:0]  src_id;
    logic [TXN_W-1:0]  txn_id;
    logic [NID_W-1:0]  return_nid;
    logic [TXN_W-1:0]  return_txn_id;
    shn_req_op_e       opcode;
    logic [2:0]        size;
    logic [PA_W-1:0]   addr;
    logic              allow_retry;
    shn_pcrd_e         pcrd_type;
    logic              excl;
    logic              instr;
    logic              stash_valid;
    logic [NID_W-1:0]  stash_nid;
    logic [PART_W-1:0] part_id;
    shn_atomic_op_e    atomic_op;
    logic              exp_comp_ack;
  } shn_req_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0] qos;
    logic [NID_W-1:0] tgt_id;
    logic [NID_W-1:0] src_id;
    logic [TXN_W-1:0] txn_id;
    shn_rsp_op_e      opcode;
    shn_resp_err_e    resp_err;
    shn_resp_t        resp;
    shn_resp_t        fwd_state;
    logic [TXN_W-1:0] dbid;
    shn_pcrd_e        pcrd_type;
  } shn_rsp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]  qos;
    logic [NID_W-1:0]  tgt_id;
    logic [NID_W-1:0]  src_id;
    logic [TXN_W-1:0]  txn_id;
    logic [NID_W-1:0]  fwd_nid;
    logic [TXN_W-1:0]  fwd_txn_id;
    shn_snp_op_e       opcode;
    logic [LINE_W-1:0] addr;
    logic              ret_to_src;
  } shn_snp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]          qos;
    logic [NID_W-1:0]          tgt_id;
    logic [NID_W-1:0]          src_id;
    logic [TXN_W-1:0]          txn_id;
    logic [NID_W-1:0]          home_nid;
    shn_dat_op_e               opcode;
    shn_resp_err_e             resp_err;
    shn_resp_t                 resp;
    shn_resp_t                 fwd_state;
    logic [TXN_W-1:0]          dbid;
    logic                      data_id;
    logic [BE_W-1:0]           be;
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
  } shn_dat_flit_t;

  // Request classes used by decode and the pipeline
  typedef enum logic [3:0] {
    CLS_READ         = 4'd0,
    CLS_READ_ONCE    = 4'd1,
    CLS_READ_NOSNP   = 4'd2,
    CLS_READ_UNIQUE  = 4'd3,
    CLS_DATALESS     = 4'd4,
    CLS_EVICT        = 4'd5,
    CLS_COPY_BACK    = 4'd6,
    CLS_WRITE_UNIQUE = 4'd7,
    CLS_WRITE_NOSNP  = 4'd8,
    CLS_CMO          = 4'd9,
    CLS_ATOMIC       = 4'd10,
    CLS_BACK_INV     = 4'd11,
    CLS_FLUSH        = 4'd12,
    CLS_ILLEGAL      = 4'd15
  } shn_req_cls_e;

  // Tracker allocation from ingress
  typedef enum logic [1:0] {
    TRK_REQ      = 2'd0,
    TRK_BACK_INV = 2'd1,
    TRK_FLUSH    = 2'd2
  } shn_trk_kind_e;

  typedef struct packed {
    shn_trk_kind_e        kind;
    shn_req_cls_e         cls;
    shn_req_flit_t        req;
    logic [N_CLUSTER-1:0] bi_presence;
    logic                 bi_unique;
  } shn_trk_alloc_t;

  // Pipeline pass request from the POC queue
  typedef enum logic [1:0] {
    PASS_FIRST    = 2'd0,
    PASS_COMPLETE = 2'd1,
    PASS_REPLAY   = 2'd2
  } shn_pass_kind_e;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    shn_pass_kind_e    kind;
    shn_req_cls_e      cls;
    shn_req_op_e       opcode;
    logic [LINE_W-1:0] line;
    logic [NID_W-1:0]  src_id;
    logic [PART_W-1:0] part_id;
    logic              excl;
    logic              instr;
    logic              has_lb;
    logic [LB_W-1:0]   lb;
    // Outcome of the snoops and write data, for a completing pass
    logic              data_in_lb;
    logic              data_dirty;
    logic              data_poison;
    logic              data_fwded;
    // What the deciding pass found and did, for a completing pass that undoes part of it
    logic              prior_hit;
    logic              prior_dirty;
    logic              data_placed;
    // An instruction fill whose way is chosen by this completing pass
    logic              fill_unplaced;
    // Size, alignment and atomic_op of an atomic pass the check
    logic              atomic_legal;
    // Stashing write: the target cluster, and its answer for the completing pass
    logic [CL_W-1:0]   stash_target;
    logic              stash_accepted;
  } shn_pass_req_t;

  // Where the requester's data comes from
  typedef enum logic [2:0] {
    DSRC_NONE     = 3'd0,
    DSRC_SLC      = 3'd1,
    DSRC_MEM_DMT  = 3'd2,
    DSRC_MEM_NODE = 3'd3,
    DSRC_SNOOP    = 3'd4,
    DSRC_LB       = 3'd5,
    DSRC_ERROR    = 3'd6
  } shn_dsrc_e;

  typedef enum logic [2:0] {
    RPL_NONE        = 3'd0,
    RPL_WAYS_LOCKED = 3'd1,
    RPL_VICTIM_BUSY = 3'd2,
    RPL_WBQ_HIT     = 3'd3,
    RPL_WBQ_FULL    = 3'd4,
    RPL_NO_BI_TRK   = 3'd5,
    RPL_NO_LB       = 3'd6,
    RPL_DEMOTED     = 3'd7
  } shn_replay_e;

  // Pass result: the whole plan of a tracker, written by the deciding pass
  typedef struct packed {
    logic [TRK_W-1:0]     trk;
    shn_pass_kind_e       kind;
    shn_replay_e          replay;
    // Ways used or allocated by the pass, recorded as the tracker's locks
    logic [SLC_SET_W-1:0] slc_set;
    logic [SF_SET_W-1:0]  sf_set;
    logic                 slc_lock;
    logic [WAY_W-1:0]     slc_way;
    logic                 sf_lock;
    logic [WAY_W-1:0]     sf_way;
    logic                 slc_hit;
    logic                 slc_dirty;
    // Snoops
    logic                 snp_valid;
    shn_snp_op_e          snp_op;
    logic [N_CLUSTER-1:0] snp_targets;
    logic                 snp_fwd;
    // Data for the requester, and its source if a snoop returns none
    shn_dsrc_e            dsrc;
    shn_dsrc_e            dsrc_fallback;
    shn_resp_t            grant;
    shn_resp_err_e        resp_err;
    // SLC fill from the tracker's line buffer, and the victim it displaces
    logic                 fill;
    logic                 evict_dirty;
    logic [WBQ_W-1:0]     wbq_idx;
    logic                 mem_write;
    // Another pass is needed once snoops or write data are in
    logic                 complete_pass;
    logic                 bi_issued;
    // The hit line's dirty bit is cleared, and the line is copied into the line buffer
    logic                 slc_clean;
    logic                 slc_to_lb;
  } shn_pass_res_t;

  // Locks held by a tracker, compared by every pass
  typedef struct packed {
    logic                 slc_valid;
    logic [SLC_SET_W-1:0] slc_set;
    logic [WAY_W-1:0]     slc_way;
    logic                 sf_valid;
    logic [SF_SET_W-1:0]  sf_set;
    logic [WAY_W-1:0]     sf_way;
  } shn_trk_lock_t;

  // Snoop engine
  typedef struct packed {
    logic [TRK_W-1:0]     trk;
    logic [LINE_W-1:0]    line;
    shn_snp_op_e          op;
    logic [N_CLUSTER-1:0] targets;
    logic [NID_W-1:0]     fwd_nid;
    logic [TXN_W-1:0]     fwd_txn_id;
    logic [QOS_W-1:0]     qos;
    logic [LB_W-1:0]      lb;
  } shn_snp_cmd_t;

  typedef struct packed {
    logic [TRK_W-1:0]     trk;
    logic                 data_rcvd;
    logic                 data_dirty;
    logic                 data_poison;
    logic                 fwded;
    logic [N_CLUSTER-1:0] still_holding;
    logic                 err;
    // SnpStash only: the target answered SnpResp UD
    logic                 stash_accepted;
  } shn_snp_done_t;

  // Memory interface
  typedef enum logic [1:0] {
    MEM_READ_DMT  = 2'd0,
    MEM_READ_NODE = 2'd1,
    MEM_WRITE     = 2'd2,
    MEM_WRITE_PTL = 2'd3
  } shn_mem_kind_e;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    shn_mem_kind_e     kind;
    logic [LINE_W-1:0] line;
    logic [LB_W-1:0]   lb;
    logic [WBQ_W-1:0]  wbq_idx;
    logic [NID_W-1:0]  return_nid;
    logic [TXN_W-1:0]  return_txn_id;
    logic [QOS_W-1:0]  qos;
    logic [PART_W-1:0] part_id;
    logic              exclusive_ok;
    shn_resp_t         grant;
    // A write reports done only once memory has answered Comp for it
    logic              wait_comp;
    // A write that releases its held queue entry and line buffer and sends nothing
    logic              drop;
  } shn_mem_cmd_t;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    shn_mem_kind_e    kind;
    shn_resp_err_e    err;
  } shn_mem_done_t;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [LB_W-1:0]   lb;
    logic [PART_W-1:0] part_id;
  } shn_wbq_alloc_t;

  // SLC data array
  typedef enum logic [2:0] {
    DA_READ_OUT = 3'd0,
    DA_READ_LB  = 3'd1,
    DA_WRITE_LB = 3'd2,
    DA_SWAP_LB  = 3'd3,
    DA_SCRUB    = 3'd4
  } shn_da_op_e;

  typedef struct packed {
    logic [TRK_W-1:0]     trk;
    shn_da_op_e           op;
    logic [SLC_SET_W-1:0] set;
    logic [WAY_W-1:0]     way;
    logic [LB_W-1:0]      lb;
    // DA_READ_LB of a line that leaves the SLC (flush, drop, dirty victim), so no corrected word
    // is written back
    logic                 line_leaves;
    // The read is of a dirty victim, whose line is the one write-back queue entry wbq_idx holds
    logic                 victim;
    logic [WBQ_W-1:0]     wbq_idx;
    logic [LINE_W-1:0]    line;
    // CompData header for DA_READ_OUT
    logic [NID_W-1:0]     tgt_id;
    logic [TXN_W-1:0]     txn_id;
    logic [QOS_W-1:0]     qos;
    shn_resp_t            resp;
    shn_resp_err_e        resp_err;
  } shn_da_cmd_t;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    shn_da_op_e       op;
    logic             poison;
  } shn_da_done_t;

  // Responses from a tracker
  typedef enum logic [2:0] {
    RC_COMP          = 3'd0,
    RC_COMP_DBID     = 3'd1,
    RC_DBID          = 3'd2,
    RC_COMP_DATA_LB  = 3'd3,
    RC_COMP_DATA_ERR = 3'd4
  } shn_rsp_kind_e;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    shn_rsp_kind_e    kind;
    logic [NID_W-1:0] tgt_id;
    logic [TXN_W-1:0] txn_id;
    logic [QOS_W-1:0] qos;
    shn_resp_t        resp;
    shn_resp_err_e    resp_err;
    logic [LB_W-1:0]  lb;
  } shn_rsp_cmd_t;

  // Line buffer ports. A row keeps the read error its data came with (memory resp_err, or DERR
  // for a double-bit error found in the SLC), and CompData from the row carries it on that beat.
  typedef struct packed {
    logic [LB_W-1:0]           lb;
    logic                      beat;
    logic                      merge;
    logic [BE_W-1:0]           be;
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
    shn_resp_err_e             err;
  } shn_lb_wr_t;

  typedef struct packed {
    logic [LB_W-1:0] lb;
    logic            beat;
  } shn_lb_rd_t;

  typedef struct packed {
    logic [BE_W-1:0]           be;
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
    shn_resp_err_e             err;
  } shn_lb_data_t;

  // Inbound events routed to the POC queue
  typedef enum logic [1:0] {
    EV_COMP_ACK     = 2'd0,
    EV_WDATA        = 2'd1,
    EV_RSP_SENT     = 2'd2,
    EV_WDATA_CANCEL = 2'd3
  } shn_trk_ev_e;

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    shn_trk_ev_e      ev;
    shn_resp_t        resp;
    logic             poison;
  } shn_trk_ev_t;

  // Atomics
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    shn_req_op_e      opcode;
    shn_atomic_op_e   aop;
    logic [2:0]       size;
    logic [5:0]       offset;
    logic [LB_W-1:0]  line_lb;
    logic [LB_W-1:0]  operand_lb;
  } shn_atom_cmd_t;

  // An atomic that fails the size, alignment or atomic_op check changes no byte
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic             illegal;
  } shn_atom_done_t;

  // EXCL_CLEAR empties every monitor that holds the line (CleanUnique). EXCL_CLEAR_OTHERS spares
  // the monitor of the cluster given with it (ReadUnique, MakeUnique, writes, atomics), so the
  // pipeline must send EXCL_CLEAR for a requester that is not a cluster. EXCL_SET_UNIQUE is an
  // exclusive read granted UC: the cluster's monitor takes the line and every other one on it is
  // cleared.
  typedef enum logic [2:0] {
    EXCL_SET          = 3'd0,
    EXCL_CHECK        = 3'd1,
    EXCL_CLEAR        = 3'd2,
    EXCL_CLEAR_OTHERS = 3'd3,
    EXCL_SET_UNIQUE   = 3'd4
  } shn_excl_op_e;

  // Partition lookup
  typedef struct packed {
    logic [SLC_WAYS-1:0] way_mask;
    logic                at_limit;
  } shn_part_info_t;

  // SRAM power states
  typedef enum logic [1:0] {
    PWR_ON     = 2'd0,
    PWR_RETAIN = 2'd1,
    PWR_OFF    = 2'd2
  } shn_pwr_e;

  // RAM power groups
  localparam int unsigned RG_DATA0 = 0;
  localparam int unsigned RG_TAG = 4;
  localparam int unsigned RG_SF = 5;
  localparam int unsigned RG_LB = 6;
  localparam int unsigned N_RAM_GRP = 7;

  // Clock-gated units
  localparam int unsigned U_INGRESS = 0;
  localparam int unsigned U_POC = 1;
  localparam int unsigned U_PIPE = 2;
  localparam int unsigned U_SF = 3;
  localparam int unsigned U_DATA = 4;
  localparam int unsigned U_SNOOP = 5;
  localparam int unsigned U_MEM = 6;
  localparam int unsigned U_DBUF = 7;
  localparam int unsigned U_ATOM = 8;
  localparam int unsigned U_PART = 9;
  localparam int unsigned U_CFG = 10;
  localparam int unsigned N_UNIT = 11;

  // Memory map region
  typedef struct packed {
    logic             valid;
    logic [PA_W-1:12] base;
    logic [PA_W-1:12] limit;
    logic [MEM_W-1:0] first_node;
    logic [1:0]       node_cnt_log2;
    logic [2:0]       granule_log2;
  } shn_mem_region_t;
  localparam int unsigned N_MEM_REGION = 8;

  // Configuration seen by the units
  typedef struct packed {
    logic                               dmt_en;
    logic                               dct_en;
    logic                               instr_alloc_en;
    logic                               scrub_en;
    logic [15:0]                        scrub_interval;
    logic [3:0]                         cg_hold;
    logic [15:0]                        starve_thresh;
    logic [7:0]                         flush_min_rate;
    logic [15:0]                        bw_window;
    logic [N_WAYGRP-1:0]                waygrp_off_req;
    logic [15:0]                        pwr_up_delay;
    shn_mem_region_t [N_MEM_REGION-1:0] mem_map;
  } shn_cfg_t;

  // Partition table write from the configuration port
  typedef struct packed {
    logic [PART_W-1:0] idx;
    logic [1:0]        field;
    logic [31:0]       data;
  } shn_part_wr_t;

  // Error reports
  typedef enum logic [2:0] {
    ERRK_ECC_CE   = 3'd0,
    ERRK_ECC_UE   = 3'd1,
    ERRK_PROTOCOL = 3'd2,
    ERRK_UNMAPPED = 3'd3,
    ERRK_MEM_ERR  = 3'd4,
    ERRK_LINK     = 3'd5
  } shn_err_kind_e;
  localparam int unsigned N_ERR_KIND = 6;

  typedef struct packed {
    logic [PA_W-1:0] addr;
    logic [7:0]      info;
  } shn_err_rec_t;

  // Events counted by the event counters
  typedef enum logic [EVT_SEL_W-1:0] {
    EVT_NONE          = 6'd0,
    EVT_SLC_HIT       = 6'd1,
    EVT_SLC_MISS      = 6'd2,
    EVT_SLC_READ_HIT  = 6'd3,
    EVT_SLC_READ_MISS = 6'd4,
    EVT_SLC_FILL      = 6'd5,
    EVT_SLC_EVICT     = 6'd6,
    EVT_SF_ALLOC      = 6'd7,
    EVT_SF_BACK_INV   = 6'd8,
    EVT_SNP_SENT      = 6'd9,
    EVT_RETRY         = 6'd10,
    EVT_PCRD_GRANT    = 6'd11,
    EVT_MEM_READ      = 6'd12,
    EVT_MEM_WRITE     = 6'd13,
    EVT_ECC_CE        = 6'd14,
    EVT_ECC_UE        = 6'd15,
    EVT_TRK_ALLOC     = 6'd16,
    EVT_TRK_OCCUPANCY = 6'd17,
    EVT_PIPE_PASS     = 6'd18,
    EVT_PIPE_REPLAY   = 6'd19,
    EVT_SET_STALL     = 6'd20,
    EVT_DMT           = 6'd21,
    EVT_DCT           = 6'd22,
    EVT_CYCLES        = 6'd23,
    EVT_PIPE_COMPLETE = 6'd24
  } shn_evt_e;
  localparam int unsigned N_EVT = 2 ** EVT_SEL_W;

  // Set-index hashes: XOR of consecutive index-wide chunks of the line address
  function automatic logic [SLC_SET_W-1:0] shn_slc_set(input logic [LINE_W-1:0] line);
    logic [SLC_SET_W-1:0] acc;
    acc = '0;
    for (int unsigned b = 0; b < LINE_W; b++) begin
      acc[b%SLC_SET_W] = acc[b%SLC_SET_W] ^ line[b];
    end
    return acc;
  endfunction

  function automatic logic [SF_SET_W-1:0] shn_sf_set(input logic [LINE_W-1:0] line);
    logic [SF_SET_W-1:0] acc;
    acc = '0;
    for (int unsigned b = 0; b < LINE_W; b++) begin
      acc[b%SF_SET_W] = acc[b%SF_SET_W] ^ line[b];
    end
    return acc;
  endfunction

  // The set bits of the line are not part of the tag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLC_TAG_W-1:0] shn_slc_tag(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:SLC_SET_W];
  endfunction

  function automatic logic [SF_TAG_W-1:0] shn_sf_tag(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:SF_SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The low line bits come back from the set index and the tag
  function automatic logic [LINE_W-1:0] shn_slc_line(input logic [SLC_SET_W-1:0] set,
                                                     input logic [SLC_TAG_W-1:0] tag);
    logic [LINE_W-1:0] line;
    logic [SLC_SET_W-1:0] low;
    line = {tag, {SLC_SET_W{1'b0}}};
    low  = set ^ shn_slc_set(line);
    return {tag, low};
  endfunction

  function automatic logic [LINE_W-1:0] shn_sf_line(input logic [SF_SET_W-1:0] set,
                                                    input logic [SF_TAG_W-1:0] tag);
    logic [  LINE_W-1:0] line;
    logic [SF_SET_W-1:0] low;
    line = {tag, {SF_SET_W{1'b0}}};
    low  = set ^ shn_sf_set(line);
    return {tag, low};
  endfunction

  function automatic shn_req_cls_e shn_classify(input shn_req_op_e op);
    unique case (op)
      REQ_READ_SHARED, REQ_READ_CLEAN: return CLS_READ;
      REQ_READ_ONCE: return CLS_READ_ONCE;
      REQ_READ_NO_SNP: return CLS_READ_NOSNP;
      REQ_READ_UNIQUE: return CLS_READ_UNIQUE;
      REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: return CLS_DATALESS;
      REQ_EVICT: return CLS_EVICT;
      REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL:
      return CLS_COPY_BACK;
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL_STASH,
      REQ_WRITE_UNIQUE_PTL_STASH:
      return CLS_WRITE_UNIQUE;
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: return CLS_WRITE_NOSNP;
      REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID: return CLS_CMO;
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: return CLS_ATOMIC;
      default: return CLS_ILLEGAL;
    endcase
  endfunction

  // The class a request is served as. An I/O requester's coherent reads are served as ReadOnce,
  // and the requests that only a cluster may send are illegal from it.
  function automatic shn_req_cls_e shn_served_cls(input shn_req_cls_e cls,
                                                  input logic [NID_W-1:0] src_id);
    if (src_id < NID_W'(N_CLUSTER)) begin
      return cls;
    end else if (cls inside {CLS_READ, CLS_READ_UNIQUE}) begin
      return CLS_READ_ONCE;
    end else if (cls inside {CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK}) begin
      return CLS_ILLEGAL;
    end
    return cls;
  endfunction

  // Copy-back credit type: write-backs, write-cleans, write-evicts and Evict
  function automatic logic shn_is_copy_back(input shn_req_op_e op);
    return op inside {REQ_EVICT, REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL,
                      REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL};
  endfunction

  // Size, alignment and atomic_op check of an atomic
  function automatic logic shn_atomic_legal(input shn_req_op_e op, input shn_atomic_op_e aop,
                                            input logic [2:0] size, input logic [5:0] offset);
    logic [5:0] align_mask;
    if (op == REQ_ATOMIC_COMPARE) begin
      // The compare half is aligned to its own size
      align_mask = 6'((6'd1 << (size - 3'd1)) - 6'd1);
      return (size >= 3'd1) && (size <= 3'd5) && ((offset & align_mask) == '0);
    end
    align_mask = 6'((6'd1 << size[1:0]) - 6'd1);
    return (size <= 3'd3) && ((offset & align_mask) == '0)
        && ((op == REQ_ATOMIC_SWAP) || (aop <= AOP_UMIN));
  endfunction

endpackage
