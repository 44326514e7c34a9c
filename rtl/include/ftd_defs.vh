// Fumaria-TDEC shared definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Symbols and LLRs
localparam integer FTD_SYM_W = 8;
localparam integer FTD_LLR_W = 6;
localparam integer FTD_LLR_MAX = 31;
localparam integer FTD_EXT_W = 7;
localparam integer FTD_KAPPA_W = 6;
localparam integer FTD_BM_W = 9;
localparam integer FTD_APRI_SUM_W = 8;

// Frame geometry
localparam integer FTD_N_MAX = 8920;
localparam integer FTD_N_MIN = 256;
localparam integer FTD_N_W = 14;
localparam integer FTD_WIN = 64;
localparam integer FTD_WIN_W = 6;
localparam integer FTD_NWIN_MAX = 140;
localparam integer FTD_SEEDS_MAX = 139;
localparam integer FTD_ACQ_MAX = 128;
localparam integer FTD_ACQ_W = 8;
localparam integer FTD_TAIL_STEPS = 4;
localparam integer FTD_OUTS_REG = 7;
localparam integer FTD_OUTS_TAIL = 8;
localparam integer FTD_PERIOD_MAX = 4;
localparam integer FTD_CW_MAX = 53552;
localparam integer FTD_CW_W = 16;

// Trellis
localparam integer FTD_STATES = 16;
localparam integer FTD_BRANCHES = 32;
localparam integer FTD_POLY_W = 5;
localparam integer FTD_LABEL_W = 4;
localparam integer FTD_LABELS_W = FTD_BRANCHES * FTD_LABEL_W;

// State metrics and max*
localparam integer FTD_SM_W = 12;
localparam integer FTD_SM_INIT_OTHER = 4096 - 384;
localparam integer FTD_LAMBDA_W = 14;
localparam integer FTD_DELTA_W = 15;
localparam integer FTD_CORR_ENTRIES = 8;
localparam integer FTD_CORR_W = 4;
localparam integer FTD_CORR_TABLE_W = FTD_CORR_ENTRIES * FTD_CORR_W;
localparam integer FTD_CORR_SPAN = 32;
localparam integer FTD_SEED_W = 4;
localparam integer FTD_SEED_SHIFT = 4;
localparam integer FTD_SEED_VEC_W = FTD_STATES * FTD_SEED_W;
localparam integer FTD_SM_VEC_W = FTD_STATES * FTD_SM_W;

// Stopping
localparam integer FTD_ITER_W = 6;
localparam integer FTD_ITER_MAX = 32;
localparam integer FTD_THETA_W = 12;
localparam integer FTD_STOP_FIXED = 0;
localparam integer FTD_STOP_S2 = 1;
localparam integer FTD_STOP_CRC = 2;
localparam integer FTD_STOP_COMBINED = 3;

// Stop reasons in the record header
localparam integer FTD_REASON_W = 4;
localparam integer FTD_REASON_LIMIT = 0;
localparam integer FTD_REASON_S2 = 1;
localparam integer FTD_REASON_CRC = 2;
localparam integer FTD_REASON_COMBINED = 3;
localparam integer FTD_REASON_BUDGET = 4;
localparam integer FTD_REASON_TABLE = 5;
localparam integer FTD_REASON_DROPPED = 6;

// CRC result codes
localparam integer FTD_CRCRES_W = 2;
localparam integer FTD_CRCRES_NONE = 0;
localparam integer FTD_CRCRES_PASS = 1;
localparam integer FTD_CRCRES_FAIL = 2;

// Synchronization
localparam integer FTD_MARKER_MAX = 192;
localparam integer FTD_MARKER_MIN = 16;
localparam integer FTD_MARKER_LEN_W = 8;
localparam integer FTD_CORR_VAL_W = 16;
localparam integer FTD_ENERGY_W = 22;
localparam integer FTD_ACC_W = 18;
localparam integer FTD_CANDIDATES = 8;
localparam integer FTD_TRACK_HALF = 16;
localparam integer FTD_SLIP_W = 8;
localparam integer FTD_SYMIDX_W = 32;
localparam integer FTD_TIME_W = 64;
localparam integer FTD_SEQ_W = 32;
localparam integer FTD_GAIN_W = 16;
localparam integer FTD_GAIN_FRAC = 12;
localparam integer FTD_AVG_W = 3;
localparam integer FTD_SNR_W = 16;
localparam integer FTD_MISS_W = 4;
localparam integer FTD_CONF_W = 3;

// Frame flags in the record header
localparam integer FTD_FLAGS_W = 8;
localparam integer FTD_FLAG_INVERTED = 0;
localparam integer FTD_FLAG_LEAD_PREDICTED = 1;
localparam integer FTD_FLAG_TRAIL_PREDICTED = 2;
localparam integer FTD_FLAG_RIGHT_JUSTIFIED = 3;
localparam integer FTD_FLAG_FIRST_AFTER_ACQ = 4;

// Derandomizer
localparam integer FTD_LFSR_W = 24;
localparam integer FTD_LFSR_LEN_W = 5;

// CRC
localparam integer FTD_CRC_W = 32;

// Ring
localparam integer FTD_RING_LANES = 8;
localparam integer FTD_RING_WORD_W = FTD_RING_LANES * FTD_LLR_W;
localparam integer FTD_RING_WORDS = 13690;
localparam integer FTD_RING_ADDR_W = 14;
localparam integer FTD_RING_SYMBOLS = FTD_RING_WORDS * FTD_RING_LANES;
localparam integer FTD_RING_GUARD = 512;
localparam integer FTD_DESC_DEPTH = 32;

// Channel, extrinsic and decision memories per engine
localparam integer FTD_CH_WORDS = 6690;
localparam integer FTD_CH_ADDR_W = 13;
localparam integer FTD_TAIL_SYMS_MAX = 32;
localparam integer FTD_DEC_WORD_W = 32;
localparam integer FTD_DEC_WORDS = 279;
localparam integer FTD_DEC_ADDR_W = 10;

// Permutation RAM
localparam integer FTD_PI_ENTRY_W = 14;
localparam integer FTD_PI_PER_WORD = 8;
localparam integer FTD_PI_DATA_W = FTD_PI_ENTRY_W * FTD_PI_PER_WORD;
localparam integer FTD_PI_CHECK_W = 8;
localparam integer FTD_PI_CODE_W = FTD_PI_DATA_W + FTD_PI_CHECK_W;
localparam integer FTD_PI_WORDS = 1115;
localparam integer FTD_PI_ADDR_W = 11;

// Budget table
localparam integer FTD_BUDGET_ENTRIES = 4;
localparam integer FTD_FILL_W = 14;

// Output records
localparam integer FTD_OUT_W = 32;
localparam integer FTD_HDR_WORDS = 6;
localparam integer FTD_REC_FRAME = 1;
localparam integer FTD_REC_DROP = 2;

/* verilator lint_on UNUSEDPARAM */
