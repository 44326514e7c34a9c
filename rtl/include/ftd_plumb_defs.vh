// Frame plumbing definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Ring positions
// A position counts symbols modulo two ring lengths, so a frame whose start
// still leads the write position is never mistaken for one a whole ring old.
localparam integer FTD_RING_POS_W = 18;
localparam integer FTD_RING_LAP = 2 * FTD_RING_SYMBOLS;
localparam integer FTD_RING_WORD_POS_W = 15;
localparam integer FTD_RING_WORD_LAP = 2 * FTD_RING_WORDS;
localparam integer FTD_RING_LANE_W = 3;
localparam integer FTD_RING_DELTA_W = 19;
localparam integer FTD_RING_GUARD_DIST = FTD_RING_SYMBOLS - FTD_RING_GUARD;
localparam integer FTD_RING_AHEAD = 4096;
localparam integer FTD_RING_WORD_AHEAD = FTD_RING_AHEAD / FTD_RING_LANES;
localparam integer FTD_RING_BEATS_W = 13;

// Stored descriptor fields
localparam integer FTD_DESC_FLAGS_W = 5;
localparam integer FTD_DESC_SLIP_W = 6;
localparam integer FTD_DESC_CTX_W = FTD_TIME_W + FTD_SNR_W + FTD_DESC_SLIP_W + FTD_DESC_FLAGS_W;
localparam integer FTD_DESC_W = FTD_RING_POS_W + FTD_DESC_CTX_W;
localparam integer FTD_DESC_COUNT_W = 6;

// Drop runs
localparam integer FTD_DROP_COUNT_W = 16;
localparam integer FTD_DROP_COUNT_MAX = 65535;

// Results held per decision bank
localparam integer FTD_ERRORS_W = 16;
localparam integer FTD_RESULT_W = 2 * FTD_ITER_W + FTD_REASON_W + FTD_CRCRES_W + FTD_ERRORS_W;

// Egress
localparam integer FTD_EGRESS_DEPTH = 4;
localparam integer FTD_EGRESS_COUNT_W = 3;
localparam integer FTD_SUMMARY_DEPTH = 2;
localparam integer FTD_SUMMARY_COUNT_W = 2;
localparam integer FTD_PAYLOAD_W = 9;
localparam integer FTD_HDR_INDEX_W = 3;
localparam integer FTD_HDR_ITER_W = 8;

// Record sequencer states
localparam integer FTD_OUT_STATE_W = 2;
localparam [FTD_OUT_STATE_W-1:0] FTD_OUT_IDLE = 2'd0;
localparam [FTD_OUT_STATE_W-1:0] FTD_OUT_HEADER = 2'd1;
localparam [FTD_OUT_STATE_W-1:0] FTD_OUT_PAYLOAD = 2'd2;

/* verilator lint_on UNUSEDPARAM */
