// Fumaria-TDEC register map

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Bus
localparam integer FTD_CSR_ADDR_W = 12;
localparam integer FTD_CSR_DATA_W = 32;
localparam integer FTD_CSR_STRB_W = 4;
localparam integer FTD_CSR_PROT_W = 3;
localparam integer FTD_CSR_RESP_W = 2;
localparam integer FTD_RESP_OKAY = 0;
localparam integer FTD_RESP_SLVERR = 2;

// Control and status
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_ID = 12'h000;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_BUILD = 12'h004;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_CTRL = 12'h008;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STATUS = 12'h00C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_IRQ_STATUS = 12'h010;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_IRQ_ENABLE = 12'h014;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_RING_FILL = 12'h018;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_NEXT_SEQ = 12'h01C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_OUT_SEQ = 12'h020;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_SYMBOLS = 12'h024;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_FLUSH_IDLE = 12'h028;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_SLOT_CTRL = 12'h02C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_SLOT_STATUS = 12'h030;

localparam [FTD_CSR_DATA_W-1:0] FTD_ID_VALUE = 32'h46544443;
localparam integer FTD_BUILD_VERSION = 1;

// BUILD fields
localparam integer FTD_BUILD_ENGINES_LSB = 0;
localparam integer FTD_BUILD_ENGINES_W = 4;
localparam integer FTD_BUILD_LANES_LSB = 4;
localparam integer FTD_BUILD_LANES_W = 2;
localparam integer FTD_BUILD_LOGMAP = 8;
localparam integer FTD_BUILD_RADIX4 = 9;
localparam integer FTD_BUILD_VERSION_LSB = 16;
localparam integer FTD_BUILD_VERSION_W = 16;

// CTRL fields
localparam integer FTD_CTRL_QUIESCE = 0;
localparam integer FTD_CTRL_APPLY = 1;
localparam integer FTD_CTRL_STATS_CLEAR = 2;
localparam integer FTD_CTRL_FLUSH = 3;
localparam integer FTD_CTRL_APPLY_SLOT = 4;

// STATUS fields
localparam integer FTD_STATUS_QUIESCED = 0;
localparam integer FTD_STATUS_PROFILE_VALID = 1;
localparam integer FTD_STATUS_TABLE_LOADED = 2;
localparam integer FTD_STATUS_APPLY_ERR_LSB = 4;
localparam integer FTD_STATUS_APPLY_ERR_W = 4;
localparam integer FTD_STATUS_SYNC_STATE_LSB = 8;
localparam integer FTD_STATUS_SYNC_STATE_W = 2;
localparam integer FTD_STATUS_POLARITY = 10;
localparam integer FTD_STATUS_FLUSHING = 11;
localparam integer FTD_STATUS_ENGINE_BUSY_LSB = 16;
localparam integer FTD_STATUS_ENGINE_BUSY_W = 4;

// Code slots
localparam integer FTD_SLOTS = 2;
localparam [FTD_CSR_ADDR_W-1:0] FTD_SLOT_STRIDE = 12'h200;

// SLOT_CTRL fields
localparam integer FTD_SLOT_CTRL_SOURCE = 0;
localparam integer FTD_SLOT_CTRL_SELECT = 1;
localparam integer FTD_SLOT_CTRL_QUIESCE_LSB = 8;

// SLOT_STATUS fields, bit LSB + s for slot s
localparam integer FTD_SLOT_STATUS_QUIESCED_LSB = 0;
localparam integer FTD_SLOT_STATUS_VALID_LSB = 4;
localparam integer FTD_SLOT_STATUS_TABLE_LOADED_LSB = 8;
localparam integer FTD_SLOT_STATUS_READY_LSB = 12;

// Interrupt events
localparam integer FTD_IRQ_W = 9;
localparam integer FTD_IRQ_FRAME = 0;
localparam integer FTD_IRQ_DROP = 1;
localparam integer FTD_IRQ_ECC_CORR = 2;
localparam integer FTD_IRQ_ECC_UNCORR = 3;
localparam integer FTD_IRQ_LOCK = 4;
localparam integer FTD_IRQ_LOSS = 5;
localparam integer FTD_IRQ_QUIESCED = 6;
localparam integer FTD_IRQ_CRC_FAIL = 7;
localparam integer FTD_IRQ_FLUSHED = 8;

// RING_FILL field
localparam integer FTD_RING_FILL_W = 14;

// FLUSH_IDLE field
localparam integer FTD_FLUSH_IDLE_W = 24;

// Apply errors
localparam integer FTD_APPLY_ERR_W = 4;
localparam integer FTD_APPLY_OK = 0;
localparam integer FTD_APPLY_NOT_QUIESCED = 1;
localparam integer FTD_APPLY_NO_TABLE = 2;
localparam integer FTD_APPLY_BAD_N = 3;
localparam integer FTD_APPLY_BAD_POLY = 4;
localparam integer FTD_APPLY_BAD_PUNCT = 5;
localparam integer FTD_APPLY_BAD_MARKER = 6;
localparam integer FTD_APPLY_BAD_DECODER = 7;
localparam integer FTD_APPLY_BAD_CORR = 8;
localparam integer FTD_APPLY_BAD_SYNC = 9;
localparam integer FTD_APPLY_BAD_DERAND = 10;
localparam integer FTD_APPLY_BAD_CRC = 11;
localparam integer FTD_APPLY_BAD_GAIN = 12;
localparam integer FTD_APPLY_BAD_REGION = 13;

// Code profile
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_N = 12'h040;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_POLY_A = 12'h044;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_POLY_B = 12'h048;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_PUNCT = 12'h04C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_PUNCT_CFG = 12'h050;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER_LEN = 12'h054;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER0 = 12'h058;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER1 = 12'h05C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER2 = 12'h060;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER3 = 12'h064;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER4 = 12'h068;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_MARKER5 = 12'h06C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_DERAND_TAPS = 12'h070;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_DERAND_SEED = 12'h074;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_DERAND_CFG = 12'h078;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_DEC = 12'h07C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_THETA = 12'h080;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_CRC_CFG = 12'h084;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_CRC_POLY = 12'h088;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_CRC_INIT = 12'h08C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_CORR0 = 12'h090;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_CORR1 = 12'h094;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_SYNC = 12'h098;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_ACQ_THRESH = 12'h09C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_TRACK_THRESH = 12'h0A0;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_GAIN = 12'h0A4;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_GAIN_DEFAULT = 12'h0A8;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_BUDGET0 = 12'h0AC;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_BUDGET1 = 12'h0B0;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_BUDGET2 = 12'h0B4;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_BUDGET3 = 12'h0B8;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF_SLOT = 12'h0BC;
localparam integer FTD_MARKER_REGS = 6;

// Slot 1 code profile
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_N = 12'h240;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_POLY_A = 12'h244;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_POLY_B = 12'h248;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_PUNCT = 12'h24C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_PUNCT_CFG = 12'h250;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_DERAND_TAPS = 12'h270;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_DERAND_SEED = 12'h274;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_DERAND_CFG = 12'h278;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_DEC = 12'h27C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_THETA = 12'h280;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_CRC_CFG = 12'h284;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_CRC_POLY = 12'h288;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_CRC_INIT = 12'h28C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PROF1_SLOT = 12'h2BC;

// Profile reset values
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_DEC_RESET = 32'h08005020;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_CORR0_RESET = 32'h01020305;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_CORR1_RESET = 32'h00000101;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_SYNC_RESET = 32'h00000301;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_GAIN_RESET = 32'h00040080;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_GAIN_DEFAULT_RESET = 32'h00001000;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_SLOT0_RESET = 32'h00010000;
localparam [FTD_CSR_DATA_W-1:0] FTD_PROF_SLOT1_RESET = 32'h00000000;

// PROF_POLY fields, polynomial k of a constituent
localparam integer FTD_POLY_STRIDE = 8;

// PROF_PUNCT and PROF_PUNCT_CFG fields
localparam integer FTD_PUNCT_STRIDE = 8;
localparam integer FTD_PUNCT_PERIOD_LSB = 0;
localparam integer FTD_PUNCT_PERIOD_W = 2;
localparam integer FTD_PUNCT_TAIL_LSB = 8;

// PROF_DERAND_CFG fields
localparam integer FTD_DERAND_ENABLE = 0;
localparam integer FTD_DERAND_LEN_LSB = 8;

// PROF_DEC fields
localparam integer FTD_DEC_KAPPA_LSB = 0;
localparam integer FTD_DEC_ACQ_LSB = 8;
localparam integer FTD_DEC_STOP_LSB = 16;
localparam integer FTD_DEC_STOP_W = 2;
localparam integer FTD_DEC_ITER_LSB = 24;

// PROF_CRC_CFG fields
localparam integer FTD_CRC_ENABLE = 0;
localparam integer FTD_CRC_WIDE = 1;
localparam integer FTD_CRC_NARROW_W = 16;

// PROF_CORR fields, eight bits per entry
localparam integer FTD_CORR_FIELD_W = 8;
localparam integer FTD_CORR_PER_REG = 4;

// PROF_SYNC fields
localparam integer FTD_SYNC_CONF_LSB = 0;
localparam integer FTD_SYNC_MISS_LSB = 8;
localparam integer FTD_CONF_MAX = 4;

// PROF_GAIN fields
localparam integer FTD_GAIN_SCALE_LSB = 0;
localparam integer FTD_GAIN_SCALE_W = 8;
localparam integer FTD_GAIN_FIXED = 8;
localparam integer FTD_GAIN_AVG_LSB = 16;
localparam integer FTD_GAIN_AVG_W = 4;
localparam integer FTD_GAIN_AVG_MAX = 7;

// PROF_BUDGET fields
localparam integer FTD_BUDGET_FILL_LSB = 0;
localparam integer FTD_BUDGET_CAP_LSB = 16;

// PROF_SLOT fields
localparam integer FTD_PROF_SLOT_BASE_LSB = 0;
localparam integer FTD_PROF_SLOT_BASE_W = 11;
localparam integer FTD_PROF_SLOT_ENABLE = 16;
localparam integer FTD_PI_LAST_WORD = 1114;

// Permutation table
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PI_ADDR = 12'h100;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PI_DATA = 12'h104;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PI_COMMIT = 12'h108;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_PI_INJECT = 12'h10C;

localparam integer FTD_PI_ADDR_INDEX_W = 14;
localparam integer FTD_PI_ADDR_SLOT = 16;
localparam integer FTD_PI_DATA_CORRECTED = 30;
localparam integer FTD_PI_DATA_UNCORR = 31;
localparam [FTD_CSR_DATA_W-1:0] FTD_PI_INJECT_MASK = 32'h00037F7F;

// Statistics
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_FRAMES = 12'h140;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_DROPPED = 12'h144;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_CRC_FAIL = 12'h148;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_ECC_CORR = 12'h14C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_ECC_UNCORR = 12'h150;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_LOCKS = 12'h154;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_LOSSES = 12'h158;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_MISSES = 12'h15C;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_SLIPS = 12'h160;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_ITERATIONS = 12'h164;
localparam [FTD_CSR_ADDR_W-1:0] FTD_REG_STAT_REFUSED = 12'h168;

// Counter numbers, in address order
localparam integer FTD_STATS = 11;
localparam integer FTD_STAT_W = 32;
localparam integer FTD_STAT_FRAMES = 0;
localparam integer FTD_STAT_DROPPED = 1;
localparam integer FTD_STAT_CRC_FAIL = 2;
localparam integer FTD_STAT_ECC_CORR = 3;
localparam integer FTD_STAT_ECC_UNCORR = 4;
localparam integer FTD_STAT_LOCKS = 5;
localparam integer FTD_STAT_LOSSES = 6;
localparam integer FTD_STAT_MISSES = 7;
localparam integer FTD_STAT_SLIPS = 8;
localparam integer FTD_STAT_ITERATIONS = 9;
localparam integer FTD_STAT_REFUSED = 10;

// Record header word 5
localparam integer FTD_HDR5_CRC_LSB = 0;
localparam integer FTD_HDR5_SLOT = 2;

/* verilator lint_on UNUSEDPARAM */
