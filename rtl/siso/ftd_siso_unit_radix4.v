// Radix-4 recursion unit

module ftd_siso_unit_radix4 #(
    parameter FORWARD = 1,
    parameter LOGMAP  = 1
) (
    clk,
    enable,
    c2,
    first_entry_s1,
    second_entry_s1,
    labels,
    corr_table,
    load_s2,
    load_metrics,
    run_s3,
    single_s3,
    metrics,
    mid_metrics,
    next_mid_metrics,
    next_metrics
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  input wire clk;
  input wire enable;
  input wire c2;
  input wire [FTD_SISO_ENTRY_W-1:0] first_entry_s1;
  input wire [FTD_SISO_ENTRY_W-1:0] second_entry_s1;
  input wire [FTD_LABELS_W-1:0] labels;
  input wire [FTD_CORR_TABLE_W-1:0] corr_table;
  input wire load_s2;
  input wire [FTD_SM_VEC_W-1:0] load_metrics;
  input wire run_s3;
  input wire single_s3;
  output reg [FTD_SM_VEC_W-1:0] metrics;
  output reg [FTD_SM_VEC_W-1:0] mid_metrics;
  output wire [FTD_SM_VEC_W-1:0] next_mid_metrics;
  output wire [FTD_SM_VEC_W-1:0] next_metrics;

  wire [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_0_s3;
  wire [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_1_s3;
  wire [ FTD_SISO_GDIFF_VEC_W-1:0] first_branch_diff_s3;
  wire [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_0_s3;
  wire [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_1_s3;
  wire [ FTD_SISO_GDIFF_VEC_W-1:0] second_branch_diff_s3;

  // Branch metrics of both steps
  ftd_siso_gamma #(
      .FORWARD(FORWARD)
  ) u_gamma_first (
      .clk(clk),
      .enable(enable),
      .c2(c2),
      .entry_s1(first_entry_s1),
      .labels(labels),
      .branch_0_s3(first_branch_0_s3),
      .branch_1_s3(first_branch_1_s3),
      .branch_diff_s3(first_branch_diff_s3)
  );

  ftd_siso_gamma #(
      .FORWARD(FORWARD)
  ) u_gamma_second (
      .clk(clk),
      .enable(enable),
      .c2(c2),
      .entry_s1(second_entry_s1),
      .labels(labels),
      .branch_0_s3(second_branch_0_s3),
      .branch_1_s3(second_branch_1_s3),
      .branch_diff_s3(second_branch_diff_s3)
  );

  // Two trellis steps
  ftd_siso_acs_radix4 #(
      .FORWARD(FORWARD),
      .LOGMAP (LOGMAP)
  ) u_acs (
      .metrics(metrics),
      .first_branch_0(first_branch_0_s3),
      .first_branch_1(first_branch_1_s3),
      .first_branch_diff(first_branch_diff_s3),
      .second_branch_0(second_branch_0_s3),
      .second_branch_1(second_branch_1_s3),
      .second_branch_diff(second_branch_diff_s3),
      .corr_table(corr_table),
      .mid_metrics(next_mid_metrics),
      .next_metrics(next_metrics)
  );

  // Load a start vector, or take one or two steps
  always @(posedge clk) begin
    if (enable) begin
      if (load_s2) begin
        metrics <= load_metrics;
      end else if (run_s3) begin
        metrics <= single_s3 ? next_mid_metrics : next_metrics;
        mid_metrics <= next_mid_metrics;
      end
    end
  end

endmodule
