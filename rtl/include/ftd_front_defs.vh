// Front end definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Shift line and quantizer
localparam integer FTD_LINE_LEN = FTD_MARKER_MAX;
localparam integer FTD_LINE_W = FTD_LINE_LEN * FTD_SYM_W;
localparam integer FTD_QUANT_DEPTH = 112;
localparam integer FTD_GAIN_RESET = 4096;
localparam integer FTD_GAIN_MAX = 65535;
localparam integer FTD_GAIN_ROUND = 2048;
localparam integer FTD_PROD_W = FTD_SYM_W + FTD_GAIN_W;
localparam integer FTD_QUANT_W = FTD_PROD_W - FTD_GAIN_FRAC + 1;

// Flush steps, counted from the first flushing cycle
// A gain still in the divider when the drain starts switches at a symbol at
// most 50 places behind the last one, which the drain reaches 30 steps later
// at two symbols per cycle. The flush ends at step 30 + 112 / LANES, after
// the last gain and estimate, due by step 30, are in force.
localparam integer FTD_LINE_FILL_W = 8;
localparam integer FTD_FLUSH_STEP_W = 8;
localparam integer FTD_FLUSH_END_STEP = 1;
localparam integer FTD_FLUSH_DRAIN = 20;
localparam integer FTD_FLUSH_DONE = 30;
localparam integer FTD_IDLE_W = 24;

// Gain switch queue, positions kept modulo 256
localparam integer FTD_GAIN_QUEUE = 3;
localparam integer FTD_GAIN_QUEUE_W = 2;
localparam integer FTD_FROM_W = 8;

// Marker averaging, gain and estimate divider
localparam integer FTD_SCALE_W = 8;
localparam integer FTD_MAG_W = 15;
localparam integer FTD_SPREAD_W = 30;
localparam integer FTD_KF_W = 16;
localparam integer FTD_MAG_SUM_W = 22;
localparam integer FTD_SPREAD_SUM_W = 37;
localparam integer FTD_AVG_COUNT_W = 8;
localparam integer FTD_GAIN_NUM_W = 46;
localparam integer FTD_GAIN_REM_W = 38;
localparam integer FTD_SNR_NUM_W = 52;
localparam integer FTD_SNR_DIV_W = 44;
localparam integer FTD_SNR_REM_W = 45;
localparam integer FTD_QUOT_W = 16;
localparam integer FTD_DIV_COUNT_W = 4;
localparam integer FTD_DIV_PHASE_W = 3;
localparam integer FTD_DIV_IDLE = 0;
localparam integer FTD_DIV_PREP = 1;
localparam integer FTD_DIV_SAT = 2;
localparam integer FTD_DIV_STEP = 3;
localparam integer FTD_DIV_DONE = 4;
localparam integer FTD_DIV_SUM = 5;
localparam integer FTD_DIV_LOAD = 6;

// Correlator trees
localparam integer FTD_GROUP = 8;
localparam integer FTD_GROUPS = FTD_LINE_LEN / FTD_GROUP;
localparam integer FTD_GROUP_W = 12;
localparam integer FTD_BLOCK = 8;
localparam integer FTD_BLOCKS = FTD_GROUPS / FTD_BLOCK;
localparam integer FTD_BLOCK_W = 15;
localparam integer FTD_TERM_W = FTD_SYM_W + 1;
localparam integer FTD_SQ_W = 2 * FTD_SYM_W - 1;
localparam integer FTD_FILL_COUNT_W = 8;

// Acquisition and tracking
localparam integer FTD_ACC_MAG_W = 17;
localparam integer FTD_REL_W = 16;
localparam integer FTD_INTERVAL_W = 2;
localparam integer FTD_WREL_W = 6;
localparam integer FTD_WIN_SPAN = 2 * FTD_TRACK_HALF;

// Code slots
// A frame's slot is the bit of symbol P + F + 16, the newest symbol of
// offset P + 17. After a frame of an invalid slot, acquisition restarts at
// offset P + 64. A marker located early in its window is decided about 45
// offsets later, so the lanes reach P + 64 only after the restart settles.
localparam integer FTD_CODE_SLOTS = 2;
localparam integer FTD_SLOT_SAMPLE_AHEAD = FTD_TRACK_HALF + 1;
localparam integer FTD_SLOT_RESTART_AHEAD = 4 * FTD_TRACK_HALF;

// Synchronizer modes
localparam integer FTD_MODE_W = 2;
localparam integer FTD_MODE_IDLE = 0;
localparam integer FTD_MODE_WAIT = 1;
localparam integer FTD_MODE_ACQ = 2;
localparam integer FTD_MODE_TRACK = 3;

// SYNC_STATE codes
localparam integer FTD_SYNC_STATE_W = 2;
localparam integer FTD_SYNC_IDLE = 0;
localparam integer FTD_SYNC_ACQUIRING = 1;
localparam integer FTD_SYNC_LOCKED = 2;

/* verilator lint_on UNUSEDPARAM */
