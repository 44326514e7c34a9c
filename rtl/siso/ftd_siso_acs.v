// Add-compare-select

module ftd_siso_acs #(
    parameter LOGMAP = 1
) (
    metric_0,
    metric_1,
    branch_0,
    branch_1,
    branch_diff,
    corr_table,
    metric_out
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  input wire [FTD_SM_W-1:0] metric_0;
  input wire [FTD_SM_W-1:0] metric_1;
  input wire [FTD_SISO_GAMMA_W-1:0] branch_0;
  input wire [FTD_SISO_GAMMA_W-1:0] branch_1;
  input wire [FTD_SISO_GDIFF_W-1:0] branch_diff;
  // verilator lint_off UNUSEDSIGNAL
  // The max-log build takes no correction
  input wire [FTD_CORR_TABLE_W-1:0] corr_table;
  // verilator lint_on UNUSEDSIGNAL
  output wire [FTD_SM_W-1:0] metric_out;

  wire [FTD_SM_W-1:0] branch_0_ext;
  wire [FTD_SM_W-1:0] branch_1_ext;
  wire [FTD_SM_W-1:0] diff_ext;
  wire [FTD_SM_W-1:0] metric_1_inv;
  wire [FTD_SM_W-1:0] csa_sum;
  wire [FTD_SM_W-2:0] csa_carry;
  wire [FTD_SM_W-1:0] compare;
  wire [FTD_SM_W-1:0] path_0;
  wire [FTD_SM_W-1:0] path_1;
  wire pick_1;
  wire [FTD_SM_W-1:0] selected;

  // Sign-extend the branch terms
  assign branch_0_ext = {{(FTD_SM_W - FTD_SISO_GAMMA_W) {branch_0[FTD_SISO_GAMMA_W-1]}}, branch_0};
  assign branch_1_ext = {{(FTD_SM_W - FTD_SISO_GAMMA_W) {branch_1[FTD_SISO_GAMMA_W-1]}}, branch_1};
  assign diff_ext = {
    {(FTD_SM_W - FTD_SISO_GDIFF_W) {branch_diff[FTD_SISO_GDIFF_W-1]}}, branch_diff
  };

  // Compare value m0 - m1 + (g0 - g1) as a 3:2 compressor and one adder
  // The +1 of the subtraction enters through the free low carry bit.
  assign metric_1_inv = ~metric_1;
  assign csa_sum = metric_0 ^ metric_1_inv ^ diff_ext;
  assign csa_carry = (metric_0[FTD_SM_W-2:0] & metric_1_inv[FTD_SM_W-2:0]) |
      (metric_0[FTD_SM_W-2:0] & diff_ext[FTD_SM_W-2:0]) |
      (metric_1_inv[FTD_SM_W-2:0] & diff_ext[FTD_SM_W-2:0]);
  assign compare = csa_sum + {csa_carry, 1'b1};

  // Path sums in parallel with the compare
  assign path_0 = metric_0 + branch_0_ext;
  assign path_1 = metric_1 + branch_1_ext;

  // Select
  assign pick_1 = compare[FTD_SM_W-1];
  assign selected = pick_1 ? path_1 : path_0;

  generate
    if (LOGMAP != 0) begin : g_logmap
      wire near_pos;
      wire near_neg;
      wire near;
      wire [FTD_SISO_CORR_IDX_W-1:0] index;
      wire [FTD_CORR_W-1:0] entry;
      wire [FTD_CORR_W-1:0] correction;

      // Look up both signs early, pick with the sign bit
      assign near_pos = ~|compare[FTD_SM_W-2:FTD_SISO_NEAR_LSB];
      assign near_neg = &compare[FTD_SM_W-2:FTD_SISO_NEAR_LSB];
      assign near = pick_1 ? near_neg : near_pos;
      assign index = compare[FTD_SISO_CORR_LSB+:FTD_SISO_CORR_IDX_W] ^
          {FTD_SISO_CORR_IDX_W{pick_1}};
      assign entry = corr_table[index*FTD_CORR_W+:FTD_CORR_W];
      assign correction = near ? entry : {FTD_CORR_W{1'b0}};

      assign metric_out = selected + {{(FTD_SM_W - FTD_CORR_W) {1'b0}}, correction};
    end else begin : g_maxlog
      assign metric_out = selected;
    end
  endgenerate

endmodule
