// Radix-2 ACS pairs for the radix-4 testbench

module tb_acs_radix2_pair (
    config_select,
    metrics,
    first_branch_0,
    first_branch_1,
    first_branch_diff,
    second_branch_0,
    second_branch_1,
    second_branch_diff,
    corr_table,
    mid_metrics,
    next_metrics
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  // Variant 2 * FORWARD + LOGMAP is selected by config_select
  localparam integer VARIANTS = 4;

  input wire [1:0] config_select;
  input wire [FTD_SM_VEC_W-1:0] metrics;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_0;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_1;
  input wire [FTD_SISO_GDIFF_VEC_W-1:0] first_branch_diff;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_0;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_1;
  input wire [FTD_SISO_GDIFF_VEC_W-1:0] second_branch_diff;
  input wire [FTD_CORR_TABLE_W-1:0] corr_table;
  output wire [FTD_SM_VEC_W-1:0] mid_metrics;
  output wire [FTD_SM_VEC_W-1:0] next_metrics;

  wire [FTD_SM_VEC_W-1:0] mid_of [VARIANTS];
  wire [FTD_SM_VEC_W-1:0] next_of[VARIANTS];

  genvar variant;
  genvar state;
  generate
    for (variant = 0; variant < VARIANTS; variant = variant + 1) begin : gen_variant
      localparam integer FORWARD = variant / 2;
      localparam integer LOGMAP = variant % 2;

      for (state = 0; state < FTD_STATES; state = state + 1) begin : gen_state
        localparam integer SOURCE_0 = FORWARD != 0 ? state / 2 : 2 * (state % 8);
        localparam integer SOURCE_1 = FORWARD != 0 ? state / 2 + 8 : 2 * (state % 8) + 1;

        // First step
        ftd_siso_acs #(
            .LOGMAP(LOGMAP)
        ) u_first (
            .metric_0(metrics[SOURCE_0*FTD_SM_W+:FTD_SM_W]),
            .metric_1(metrics[SOURCE_1*FTD_SM_W+:FTD_SM_W]),
            .branch_0(first_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_1(first_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_diff(first_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]),
            .corr_table(corr_table),
            .metric_out(mid_of[variant][state*FTD_SM_W+:FTD_SM_W])
        );

        // Second step from the first step's metrics
        ftd_siso_acs #(
            .LOGMAP(LOGMAP)
        ) u_second (
            .metric_0(mid_of[variant][SOURCE_0*FTD_SM_W+:FTD_SM_W]),
            .metric_1(mid_of[variant][SOURCE_1*FTD_SM_W+:FTD_SM_W]),
            .branch_0(second_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_1(second_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_diff(second_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]),
            .corr_table(corr_table),
            .metric_out(next_of[variant][state*FTD_SM_W+:FTD_SM_W])
        );
      end
    end
  endgenerate

  assign mid_metrics  = mid_of[config_select];
  assign next_metrics = next_of[config_select];

endmodule
