// Output stage definitions

// Every module includes this file whole and uses only some of it.
/* verilator lint_off UNUSEDPARAM */

// Trellis state and label fields
localparam integer FTD_STATES_W = 4;
localparam integer FTD_LABEL_U = 3;
localparam integer FTD_LABEL_P1 = 2;
localparam integer FTD_LABEL_P2 = 1;
localparam integer FTD_LABEL_P3 = 0;

// Puncture mask fields of constituent 1
localparam integer FTD_MASK_SYS = 0;
localparam integer FTD_MASK_P1A = 1;
localparam integer FTD_MASK_P2A = 2;
localparam integer FTD_MASK_P3A = 3;
localparam integer FTD_PUNCT_MASKS_W = FTD_PERIOD_MAX * FTD_OUTS_REG;
localparam integer FTD_PUNCT_PERIOD_W = 2;

// Lambda datapath
localparam integer FTD_LLR_AB_W = FTD_SM_W + 1;
localparam integer FTD_LLR_DIFF_W = FTD_LAMBDA_W + 1;
localparam integer FTD_LLR_L_W = FTD_DELTA_W - 1;
localparam integer FTD_LLR_EXT_W = FTD_DELTA_W;
localparam integer FTD_LLR_MAG_W = FTD_DELTA_W - 1;
localparam integer FTD_LLR_MIN_W = 14;
localparam integer FTD_LLR_CORR_IDX_W = 3;
localparam integer FTD_LLR_CORR_LSB = 2;
localparam integer FTD_LLR_CORR_MSB = 4;

// Received constituent-1 hard values
localparam integer FTD_LLR_HARD_W = 4;
localparam integer FTD_LLR_HARD_SYS = 3;
localparam integer FTD_LLR_HARD_P1 = 2;
localparam integer FTD_LLR_HARD_P2 = 1;
localparam integer FTD_LLR_HARD_P3 = 0;

// Reorder buffer
localparam integer FTD_LLR_RO_W = FTD_LLR_HARD_W + 1;
localparam integer FTD_LLR_RO_DEPTH = 2 * FTD_WIN;
localparam integer FTD_LLR_RO_ADDR_W = FTD_WIN_W + 1;

// Results
localparam integer FTD_LLR_ERR_W = 16;
localparam integer FTD_LLR_ERR_STEP_W = 3;
localparam integer FTD_CRC16_W = 16;
localparam integer FTD_DEC_BIT_W = 5;
localparam integer FTD_DEC_BANKS = 2;
localparam integer FTD_LLR_DEC_RAM_ADDR_W = FTD_N_W - FTD_DEC_BIT_W;

/* verilator lint_on UNUSEDPARAM */
