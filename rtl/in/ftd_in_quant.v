// Symbol quantizer

module ftd_in_quant (
    ftd_in_quant_symbol,
    ftd_in_quant_gain,
    ftd_in_quant_llr
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam [FTD_PROD_W-1:0] ROUND = FTD_GAIN_ROUND[FTD_PROD_W-1:0];
  localparam integer LEVEL_W = FTD_PROD_W - FTD_GAIN_FRAC;
  localparam [LEVEL_W-1:0] LEVEL_MAX = FTD_LLR_MAX[LEVEL_W-1:0];

  input wire [FTD_SYM_W-1:0] ftd_in_quant_symbol;
  input wire [FTD_GAIN_W-1:0] ftd_in_quant_gain;
  output wire [FTD_LLR_W-1:0] ftd_in_quant_llr;

  wire negative;
  wire [FTD_SYM_W-1:0] magnitude;
  wire [FTD_PROD_W-1:0] product;
  wire [FTD_PROD_W-1:0] rounded;
  wire [LEVEL_W-1:0] level;
  wire [FTD_LLR_W-1:0] clipped;
  wire [FTD_GAIN_FRAC-1:0] unused_fraction;

  // Scale the magnitude, round half away from zero
  assign negative = ftd_in_quant_symbol[FTD_SYM_W-1];
  assign magnitude = negative ? (~ftd_in_quant_symbol + 1'b1) : ftd_in_quant_symbol;
  assign product = magnitude * ftd_in_quant_gain;
  assign rounded = product + ROUND;
  assign level = rounded[FTD_PROD_W-1:FTD_GAIN_FRAC];
  assign unused_fraction = rounded[FTD_GAIN_FRAC-1:0];

  // Saturate, then restore the sign
  assign clipped = level > LEVEL_MAX ? LEVEL_MAX[FTD_LLR_W-1:0] : level[FTD_LLR_W-1:0];
  assign ftd_in_quant_llr = negative ? (~clipped + 1'b1) : clipped;

endmodule
