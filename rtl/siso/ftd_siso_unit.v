// Recursion unit

module ftd_siso_unit #(
    parameter FORWARD = 1,
    parameter LOGMAP  = 1
) (
    clk,
    enable,
    c2,
    entry_s1,
    labels,
    corr_table,
    load_s2,
    load_metrics,
    run_s3,
    metrics,
    next_metrics
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  input wire clk;
  input wire enable;
  input wire c2;
  input wire [FTD_SISO_ENTRY_W-1:0] entry_s1;
  input wire [FTD_LABELS_W-1:0] labels;
  input wire [FTD_CORR_TABLE_W-1:0] corr_table;
  input wire load_s2;
  input wire [FTD_SM_VEC_W-1:0] load_metrics;
  input wire run_s3;
  output reg [FTD_SM_VEC_W-1:0] metrics;
  output wire [FTD_SM_VEC_W-1:0] next_metrics;

  wire [FTD_SISO_BRANCH_VEC_W-1:0] branch_0_s3;
  wire [FTD_SISO_BRANCH_VEC_W-1:0] branch_1_s3;
  wire [ FTD_SISO_GDIFF_VEC_W-1:0] branch_diff_s3;

  // Branch metrics
  ftd_siso_gamma #(
      .FORWARD(FORWARD)
  ) u_gamma (
      .clk(clk),
      .enable(enable),
      .c2(c2),
      .entry_s1(entry_s1),
      .labels(labels),
      .branch_0_s3(branch_0_s3),
      .branch_1_s3(branch_1_s3),
      .branch_diff_s3(branch_diff_s3)
  );

  // Butterfly of 16 ACS
  genvar state;
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_state
      localparam integer SOURCE_0 = FORWARD ? state / 2 : 2 * (state % (FTD_STATES / 2));
      localparam integer SOURCE_1 = FORWARD ? state / 2 + FTD_STATES / 2 : SOURCE_0 + 1;

      ftd_siso_acs #(
          .LOGMAP(LOGMAP)
      ) u_acs (
          .metric_0(metrics[SOURCE_0*FTD_SM_W+:FTD_SM_W]),
          .metric_1(metrics[SOURCE_1*FTD_SM_W+:FTD_SM_W]),
          .branch_0(branch_0_s3[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
          .branch_1(branch_1_s3[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
          .branch_diff(branch_diff_s3[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]),
          .corr_table(corr_table),
          .metric_out(next_metrics[state*FTD_SM_W+:FTD_SM_W])
      );
    end
  endgenerate

  // Load a start vector or take the step
  always @(posedge clk) begin
    if (enable) begin
      if (load_s2) begin
        metrics <= load_metrics;
      end else if (run_s3) begin
        metrics <= next_metrics;
      end
    end
  end

endmodule
