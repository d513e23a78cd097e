// Niihau-FEC shared constants and field layouts, included inside every module
// after its ZMAX parameter.

// line side
localparam LANES = 144;
localparam LLR_W = 4;
localparam WORD_W = LANES * LLR_W;
localparam LANE_W = 8;
localparam WNUM_W = 16;
localparam FRAME_W = 4;
localparam LLR_MAX = 7;

// code geometry
localparam NB_MAX = 64;
localparam MB_MAX = 12;
localparam RW_MAX = 24;
localparam COL_W = 6;
localparam ROW_W = 4;
localparam NB_W = 7;
localparam ZLOG_W = 4;
localparam ZLOG_MIN = 4;
localparam ZLOG_MAX = $clog2(ZMAX);
localparam SHIFT_W = 8;
localparam CW_W = 16;
localparam CSLOT_N = 2;
localparam CSLOT_W = 1;

// decoder arithmetic
localparam P_W = 7;
localparam P_MAX = 63;
localparam MIN_W = 6;
localparam MAG_W = 5;
localparam MAG_MAX = 31;
localparam OFFSET = 1;
localparam EDGE_W = 5;
localparam MSG_W = MAG_W + MAG_W + COL_W + RW_MAX;
localparam ITER_W = 6;

// ingest slots and RAM words
localparam ING_SLOTS = 8;
localparam ISLOT_W = 3;
localparam ING_POS = 4 * ZMAX;
localparam ING_RAM_W = ING_POS * LLR_W;
localparam ING_DEPTH = 16;
localparam IWORD_W = 4;
localparam LEVEL_W = 4;
localparam IG_RD_LAT = 2;

// decoder slots
localparam DEC_SLOTS = 4;
localparam DSLOT_W = 2;
localparam CT_RD_LAT = 1;

// burst table
localparam BT_DEPTH = 128;
localparam TAG_W = 7;
localparam BTCNT_W = 8;

// reorder
localparam RO_DESC = 48;
localparam DESC_W = 6;
localparam RO_PAGES = 144;
localparam PAGE_W = 8;
localparam PAGE_BITS = 4 * ZMAX;
localparam CWPAGE_W = 4;
localparam PCNT_W = 8;

// identifiers
localparam ONU_W = 8;
localparam BURST_W = 16;
localparam IDX_W = 16;
localparam PROF_N = 8;
localparam PROFNUM_W = 3;
localparam CAUSE_W = 3;

// abort causes
localparam CAUSE_NONE = 3'd0;
localparam CAUSE_MISS = 3'd1;
localparam CAUSE_COLLISION = 3'd2;
localparam CAUSE_LATE = 3'd3;
localparam CAUSE_OVERFLOW = 3'd4;

// correlator abort events
localparam CO_EVT_MISS = 2'd1;
localparam CO_EVT_COLLISION = 2'd2;

// grant (grant_tdata)
localparam GNT_W = 64;
localparam GNT_FRAME_LSB = 0;
localparam GNT_START_LSB = 4;
localparam GNT_WORDS_LSB = 20;
localparam GNT_ONU_LSB = 36;
localparam GNT_PROF_LSB = 44;

// active profile, one per profile number in rg_prof_active
localparam PRF_DELIM_LSB = 0;
localparam PRF_LEN_LSB = 64;
localparam PRF_LEN_W = 7;
localparam PRF_MAXERR_LSB = 71;
localparam PRF_WIN_LSB = 78;
localparam PRF_WIN_W = 8;
localparam PRF_PUNC_LSB = 86;
localparam PRF_SHORT_LSB = 100;
localparam PRF_CUT_W = 14;
localparam PRF_CSLOT_LSB = 114;
localparam PRF_EN_LSB = 115;
localparam PRF_W = 116;

// burst context, from the grant snapshot to ingest
localparam CTX_N_LSB = 0;
localparam CTX_K_LSB = 16;
localparam CTX_P_LSB = 32;
localparam CTX_S_LSB = 48;
localparam CTX_SLAST_LSB = 64;
localparam CTX_COUNT_LSB = 80;
localparam CTX_ONU_LSB = 96;
localparam CTX_BURST_LSB = 104;
localparam CTX_CSLOT_LSB = 120;
localparam CTX_W = 121;

// codeword descriptor, from ingest through the scheduler to decoder and reorder
localparam CWD_TAG_LSB = 0;
localparam CWD_IDX_LSB = 7;
localparam CWD_ONU_LSB = 23;
localparam CWD_BURST_LSB = 31;
localparam CWD_CSLOT_LSB = 47;
localparam CWD_LAST_LSB = 48;
localparam CWD_P_LSB = 49;
localparam CWD_S_LSB = 65;
localparam CWD_K_LSB = 81;
localparam CWD_N_LSB = 97;
localparam CWD_W = 113;

// status record, first beat of every packet
localparam REC_ONU_LSB = 0;
localparam REC_BURST_LSB = 8;
localparam REC_IDX_LSB = 24;
localparam REC_ITERS_LSB = 40;
localparam REC_CORRECTED_BIT = 46;
localparam REC_FAILED_BIT = 47;
localparam REC_ABORTED_BIT = 48;
localparam REC_CAUSE_LSB = 49;
localparam REC_LAST_BIT = 52;
localparam REC_CSLOT_BIT = 53;
localparam REC_INFO_LSB = 56;
localparam REC_CORRBITS_LSB = 72;

// output stream
localparam OUT_W = 128;
localparam KEEP_W = 16;

// APB
localparam APB_AW = 16;
localparam APB_DW = 32;
localparam CT_AW = 12;
