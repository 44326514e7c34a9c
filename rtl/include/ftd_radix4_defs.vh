// Radix-4 definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Steps per cycle
localparam integer FTD_R4_STEPS = 2;

// Ring word and copy bus
localparam integer FTD_R4_LANES = 16;
localparam integer FTD_R4_WORD_W = FTD_R4_LANES * FTD_LLR_W;
localparam integer FTD_R4_RING_WORDS = 6845;
localparam integer FTD_R4_RING_ADDR_W = 13;

// Channel RAM banks of even and odd words
localparam integer FTD_R4_CH_BANKS = 2;
localparam integer FTD_R4_CH_BANK_WORDS = 3345;
localparam integer FTD_R4_CH_BANK_ADDR_W = 12;
localparam integer FTD_R4_CH_BUF_WORDS = 6;

// Pair streams, step 2j in the low slice and 2j + 1 in the high slice
localparam integer FTD_R4_PAIR_LLR_W = FTD_R4_STEPS * FTD_LLR_W;
localparam integer FTD_R4_PAIR_EXT_W = FTD_R4_STEPS * FTD_EXT_W;
localparam integer FTD_R4_PAIR_TX_W = FTD_R4_STEPS * 4;
localparam integer FTD_R4_PAIR_ADDR_W = FTD_R4_STEPS * FTD_N_W;
localparam integer FTD_R4_PAIR_SM_W = FTD_R4_STEPS * FTD_SM_VEC_W;

// Core buffers
localparam integer FTD_R4_WIN_PAIRS = 32;
localparam integer FTD_R4_WIN_PAIR_W = 5;

// Extrinsic banks by the low address bits
localparam integer FTD_R4_XBANKS = 4;
localparam integer FTD_R4_XBANK_W = 2;
localparam integer FTD_R4_XBANK_WORDS = 2230;
localparam integer FTD_R4_XBANK_ADDR_W = 12;

// Extrinsic read path
localparam integer FTD_R4_READ_LEAD = 8;
localparam integer FTD_R4_READ_QUEUE = 4;
localparam integer FTD_R4_SLOTS = 16;
localparam integer FTD_R4_SLOT_W = 4;

// Extrinsic write path
localparam integer FTD_R4_WRITE_QUEUE = 4;
localparam integer FTD_R4_HOLD_LEVEL = 4;

// Permutation prefetch FIFO of one engine, in words
localparam integer FTD_R4_PI_FIFO_WORDS = 4;

/* verilator lint_on UNUSEDPARAM */
