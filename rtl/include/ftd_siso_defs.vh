// Recursion core definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Input stage
localparam integer FTD_SISO_IN_DEPTH = 2;
localparam integer FTD_SISO_IN_COUNT_W = 2;

// Input buffer entry
localparam integer FTD_SISO_BANKS = 6;
localparam integer FTD_SISO_BANK_W = 3;
localparam integer FTD_SISO_READERS = 4;
localparam integer FTD_SISO_TX_W = 4;
localparam integer FTD_SISO_SIDE_W = FTD_N_W;
localparam integer FTD_SISO_APRI_LSB = 0;
localparam integer FTD_SISO_R1_LSB = FTD_SISO_APRI_LSB + FTD_EXT_W;
localparam integer FTD_SISO_R2_LSB = FTD_SISO_R1_LSB + FTD_LLR_W;
localparam integer FTD_SISO_R3_LSB = FTD_SISO_R2_LSB + FTD_LLR_W;
localparam integer FTD_SISO_SIDE_LSB = FTD_SISO_R3_LSB + FTD_LLR_W;
localparam integer FTD_SISO_ENTRY_W = FTD_SISO_SIDE_LSB + FTD_SISO_SIDE_W;

// Side field of a constituent-1 entry (constituent 2 keeps the address)
localparam integer FTD_SISO_SIDE_RS_LSB = 0;
localparam integer FTD_SISO_SIDE_TX_LSB = FTD_LLR_W;
localparam integer FTD_SISO_SIDE_PAD_W = FTD_SISO_SIDE_W - FTD_LLR_W - FTD_SISO_TX_W;

// Reader numbers
localparam integer FTD_SISO_READ_FWD = 0;
localparam integer FTD_SISO_READ_BWD = 1;
localparam integer FTD_SISO_READ_ACQ0 = 2;
localparam integer FTD_SISO_READ_ACQ1 = 3;
localparam integer FTD_SISO_ACQ_UNITS = 2;

// Bank of each reader, counted from the backward reader's bank
localparam [FTD_SISO_BANK_W-1:0] FTD_SISO_BANK_NEXT = 3'd1;
localparam [FTD_SISO_BANK_W-1:0] FTD_SISO_BANK_NEAR = 3'd2;
localparam [FTD_SISO_BANK_W-1:0] FTD_SISO_BANK_FAR = 3'd4;

// Branch metrics
localparam integer FTD_SISO_GAMMA_W = FTD_BM_W;
localparam integer FTD_SISO_GDIFF_W = FTD_BM_W + 1;
localparam integer FTD_SISO_BRANCH_VEC_W = FTD_STATES * FTD_SISO_GAMMA_W;
localparam integer FTD_SISO_GDIFF_VEC_W = FTD_STATES * FTD_SISO_GDIFF_W;

// Correction index, taken from the one's complement magnitude
localparam integer FTD_SISO_CORR_LSB = 2;
localparam integer FTD_SISO_CORR_IDX_W = 3;
localparam integer FTD_SISO_NEAR_LSB = 5;

// Schedule
localparam integer FTD_SISO_POS_W = 16;
localparam integer FTD_SISO_WIN_IDX_W = FTD_SISO_POS_W - FTD_WIN_W;
localparam integer FTD_SISO_LAG_W = 9;
localparam integer FTD_SISO_STEP_W = FTD_N_W + 2;

// Start vector kinds
localparam integer FTD_SISO_KIND_W = 2;
localparam [FTD_SISO_KIND_W-1:0] FTD_SISO_KIND_ZERO = 2'd0;
localparam [FTD_SISO_KIND_W-1:0] FTD_SISO_KIND_SEED = 2'd1;
localparam [FTD_SISO_KIND_W-1:0] FTD_SISO_KIND_TERM = 2'd2;

// Backward load sources
localparam integer FTD_SISO_SRC_W = 2;
localparam [FTD_SISO_SRC_W-1:0] FTD_SISO_SRC_INIT = 2'd0;
localparam [FTD_SISO_SRC_W-1:0] FTD_SISO_SRC_ACQ0 = 2'd1;
localparam [FTD_SISO_SRC_W-1:0] FTD_SISO_SRC_ACQ1 = 2'd2;

// Seed store
localparam integer FTD_SISO_SEED_DEPTH = 2 * FTD_SEEDS_MAX;
localparam integer FTD_SISO_SEED_ADDR_W = 9;
localparam integer FTD_SISO_SEED_MAX = 15;

// Termination
localparam integer FTD_SISO_TAIL_VALUES = 4;
localparam integer FTD_SISO_TAIL_BUS_W = 2 * FTD_TAIL_STEPS * FTD_SISO_TAIL_VALUES * FTD_LLR_W;
localparam integer FTD_SISO_TERM_COUNT_W = 3;
localparam integer FTD_SISO_TAIL_STEP_W = 2;
localparam integer FTD_SISO_TAIL_INDEX_W = 8;

/* verilator lint_on UNUSEDPARAM */
