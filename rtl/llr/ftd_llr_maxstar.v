// Lambda tree max-star node

module ftd_llr_maxstar #(
    parameter LOGMAP = 1
) (
    ftd_csr_corr,
    x0,
    x1,
    result
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  input wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  input wire [FTD_LAMBDA_W-1:0] x0;
  input wire [FTD_LAMBDA_W-1:0] x1;
  output wire [FTD_LAMBDA_W-1:0] result;

  wire [FTD_LLR_DIFF_W-1:0] diff;
  wire diff_negative;
  wire [FTD_LAMBDA_W-1:0] selected;
  wire [FTD_CORR_W-1:0] correction;

  // Compare on one extra bit
  assign diff = {x0[FTD_LAMBDA_W-1], x0} - {x1[FTD_LAMBDA_W-1], x1};
  assign diff_negative = diff[FTD_LLR_DIFF_W-1];
  assign selected = diff_negative ? x1 : x0;

  generate
    if (LOGMAP != 0) begin : g_logmap
      wire [FTD_LLR_DIFF_W-1:FTD_LLR_CORR_LSB] magnitude;
      wire near;
      wire [FTD_LLR_CORR_IDX_W-1:0] index;

      // Index the table by the one's complement magnitude
      assign magnitude = diff[FTD_LLR_DIFF_W-1:FTD_LLR_CORR_LSB] ^
          {(FTD_LLR_DIFF_W - FTD_LLR_CORR_LSB) {diff_negative}};
      assign near = ~|magnitude[FTD_LLR_DIFF_W-1:FTD_LLR_CORR_MSB+1];
      assign index = magnitude[FTD_LLR_CORR_MSB:FTD_LLR_CORR_LSB];
      assign correction = near ? ftd_csr_corr[index*FTD_CORR_W+:FTD_CORR_W] : {FTD_CORR_W{1'b0}};
    end else begin : g_maxlog
      wire unused_corr;

      assign unused_corr = ^ftd_csr_corr;
      assign correction  = {FTD_CORR_W{1'b0}};
    end
  endgenerate

  assign result = selected + {{(FTD_LAMBDA_W - FTD_CORR_W) {1'b0}}, correction};

endmodule
