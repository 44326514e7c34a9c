// Backward recursion unit for layout

module ftd_siso_unit_backward #(
    parameter LOGMAP = 1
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
  output wire [FTD_SM_VEC_W-1:0] metrics;
  output wire [FTD_SM_VEC_W-1:0] next_metrics;

  ftd_siso_unit #(
      .FORWARD(0),
      .LOGMAP (LOGMAP)
  ) u_unit (
      .clk(clk),
      .enable(enable),
      .c2(c2),
      .entry_s1(entry_s1),
      .labels(labels),
      .corr_table(corr_table),
      .load_s2(load_s2),
      .load_metrics(load_metrics),
      .run_s3(run_s3),
      .metrics(metrics),
      .next_metrics(next_metrics)
  );

endmodule
