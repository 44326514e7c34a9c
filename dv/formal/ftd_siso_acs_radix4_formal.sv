// Radix-4 ACS first-level proof

module ftd_siso_acs_radix4_formal (
    metrics,
    first_branch_0,
    first_branch_1,
    first_branch_diff,
    second_branch_0,
    second_branch_1,
    second_branch_diff,
    corr_table
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  // Parameter set 2 * FORWARD + LOGMAP
  localparam int VARIANTS = 4;
  localparam int HALF = FTD_STATES / 2;

  input logic [FTD_SM_VEC_W-1:0] metrics;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_0;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_1;
  input logic [FTD_SISO_GDIFF_VEC_W-1:0] first_branch_diff;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_0;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_1;
  input logic [FTD_SISO_GDIFF_VEC_W-1:0] second_branch_diff;
  input logic [FTD_CORR_TABLE_W-1:0] corr_table;

  genvar variant;
  genvar state;
  generate
    for (variant = 0; variant < VARIANTS; variant = variant + 1) begin : g_variant
      localparam int FORWARD = variant / 2;
      localparam int LOGMAP = variant % 2;

      logic [FTD_SM_VEC_W-1:0] radix4_mid;
      // verilator lint_off UNUSEDSIGNAL
      // The second level is not compared here
      logic [FTD_SM_VEC_W-1:0] radix4_next;
      // verilator lint_on UNUSEDSIGNAL
      logic [FTD_SM_VEC_W-1:0] radix2_mid;

      // Unit under proof
      ftd_siso_acs_radix4 #(
          .FORWARD(FORWARD),
          .LOGMAP (LOGMAP)
      ) u_radix4 (
          .metrics(metrics),
          .first_branch_0(first_branch_0),
          .first_branch_1(first_branch_1),
          .first_branch_diff(first_branch_diff),
          .second_branch_0(second_branch_0),
          .second_branch_1(second_branch_1),
          .second_branch_diff(second_branch_diff),
          .corr_table(corr_table),
          .mid_metrics(radix4_mid),
          .next_metrics(radix4_next)
      );

      // One radix-2 step, wired from the recursion rules
      // Forward state 2j + a comes from j and j + 8, backward state s from
      // 2(s mod 8) and 2(s mod 8) + 1, with the x0 candidate on port 0.
      for (state = 0; state < FTD_STATES; state = state + 1) begin : g_radix2
        localparam int PREV_0 = FORWARD != 0 ? state / 2 : 2 * (state % HALF);
        localparam int PREV_1 = FORWARD != 0 ? state / 2 + HALF : 2 * (state % HALF) + 1;

        ftd_siso_acs #(
            .LOGMAP(LOGMAP)
        ) u_first (
            .metric_0(metrics[PREV_0*FTD_SM_W+:FTD_SM_W]),
            .metric_1(metrics[PREV_1*FTD_SM_W+:FTD_SM_W]),
            .branch_0(first_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_1(first_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_diff(first_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]),
            .corr_table(corr_table),
            .metric_out(radix2_mid[state*FTD_SM_W+:FTD_SM_W])
        );
      end

      // Compare the first level bit for bit
      always_comb begin
        assert (radix4_mid == radix2_mid);
      end
    end
  endgenerate

endmodule
