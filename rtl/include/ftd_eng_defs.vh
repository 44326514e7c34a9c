// Engine shell definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Profile fields seen by the engine
localparam integer FTD_BM_MASKS_W = FTD_PERIOD_MAX * FTD_OUTS_REG;
localparam integer FTD_BM_PERIOD_W = 2;
localparam integer FTD_BM_TAIL_FIELDS = 32;
localparam integer FTD_BM_TAIL_W = FTD_BM_TAIL_FIELDS * FTD_LLR_W;
localparam integer FTD_BM_TX_W = 4;
localparam integer FTD_BM_OUT_W = 3;
localparam integer FTD_BM_PHASE_W = 2;

// Regular outputs of a step, in transmission order
localparam integer FTD_BM_OUT_SYS = 0;
localparam integer FTD_BM_OUT_P1A = 1;
localparam integer FTD_BM_OUT_P2A = 2;
localparam integer FTD_BM_OUT_P3A = 3;
localparam integer FTD_BM_OUT_P1B = 4;
localparam integer FTD_BM_OUT_P2B = 5;
localparam integer FTD_BM_OUT_P3B = 6;

// Channel word and step window
localparam integer FTD_BM_LANE_W = 3;
localparam integer FTD_BM_WINDOW_SYMS = 2 * FTD_RING_LANES;
localparam integer FTD_BM_INDEX_W = 4;
localparam integer FTD_BM_BUF_WORDS = 4;
localparam integer FTD_BM_BUF_PTR_W = 2;
localparam integer FTD_BM_BUF_COUNT_W = 3;

// Tail capture over the five copy words that 32 symbols can span
localparam integer FTD_BM_RAW_WORDS = 5;
localparam integer FTD_BM_RAW_SYMS = FTD_BM_RAW_WORDS * FTD_RING_LANES;
localparam integer FTD_BM_RAW_PTR_W = 6;
localparam integer FTD_BM_UNPACK_W = 5;
localparam integer FTD_BM_SLOT_W = 3;

// Derandomizer setup counter
localparam integer FTD_BM_SETUP_W = 6;

// Code slots of an engine's jobs
localparam integer FTD_ENG_SLOTS = 2;

// Engine input join
localparam integer FTD_ENG_JOIN_DEPTH = 3;
localparam integer FTD_ENG_JOIN_COUNT_W = 2;
localparam integer FTD_ENG_STEP_W = FTD_EXT_W + 4 * FTD_LLR_W + FTD_BM_TX_W + FTD_N_W;

// Sequencer states
localparam integer FTD_SEQ_STATE_W = 3;
localparam [FTD_SEQ_STATE_W-1:0] FTD_SEQ_IDLE = 3'd0;
localparam [FTD_SEQ_STATE_W-1:0] FTD_SEQ_COPY = 3'd1;
localparam [FTD_SEQ_STATE_W-1:0] FTD_SEQ_TERM = 3'd2;
localparam [FTD_SEQ_STATE_W-1:0] FTD_SEQ_HALF = 3'd3;
localparam [FTD_SEQ_STATE_W-1:0] FTD_SEQ_DECIDE = 3'd4;
localparam [FTD_SEQ_STATE_W-1:0] FTD_SEQ_DONE = 3'd5;
localparam integer FTD_SEQ_BANKS = 2;
localparam integer FTD_SEQ_MIN_W = 14;
localparam integer FTD_SEQ_ERR_W = 16;

// Permutation RAM code
localparam integer FTD_PI_SYN_W = 7;
localparam integer FTD_PI_CHECK_LSB = FTD_PI_DATA_W;
localparam integer FTD_PI_PARITY_BIT = FTD_PI_CODE_W - 1;
localparam integer FTD_PI_POS_MAX = FTD_PI_DATA_W + FTD_PI_SYN_W;
localparam integer FTD_PI_SLOT_W = 3;

// PI_INJECT fields
localparam integer FTD_PI_INJECT_W = 18;
localparam integer FTD_PI_BIT_W = 7;
localparam integer FTD_PI_INJECT_A_LSB = 0;
localparam integer FTD_PI_INJECT_B_LSB = 8;
localparam integer FTD_PI_INJECT_A_EN = 16;
localparam integer FTD_PI_INJECT_B_EN = 17;

// Read flags
localparam integer FTD_PI_FLAGS_W = 2;
localparam integer FTD_PI_FLAG_CORR = 0;
localparam integer FTD_PI_FLAG_UNCORR = 1;

// Prefetch FIFO of one engine, in words
localparam integer FTD_PI_FIFO_WORDS = 2;
localparam integer FTD_PI_FIFO_COUNT_W = 2;
localparam integer FTD_PI_INFLIGHT_W = 2;
localparam integer FTD_PI_EPOCH_W = 2;

/* verilator lint_on UNUSEDPARAM */
