// Radix-4 recursion unit with the flops its outputs feed, for layout
//
// In ftd_siso the combinational outputs of a radix-4 unit reach a flop
// through at most a 2:1 select: the backward unit's start vector, the seed
// capture and the alpha buffer's write data. This block holds the unit and
// one such select and flop per state metric, so that the two-step path is
// timed to the flop that takes it, not to a port budget of the unit
// constraints.

module ftd_siso_unit_radix4_capture #(
    parameter FORWARD = 1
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
    capture,
    capture_mid,
    metrics,
    mid_metrics,
    captured_metrics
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
  input wire capture;
  input wire capture_mid;
  output wire [FTD_SM_VEC_W-1:0] metrics;
  output wire [FTD_SM_VEC_W-1:0] mid_metrics;
  output reg [FTD_SM_VEC_W-1:0] captured_metrics;

  wire [FTD_SM_VEC_W-1:0] next_mid_metrics;
  wire [FTD_SM_VEC_W-1:0] next_metrics;

  ftd_siso_unit_radix4 #(
      .FORWARD(FORWARD),
      .LOGMAP (1)
  ) u_unit (
      .clk(clk),
      .enable(enable),
      .c2(c2),
      .first_entry_s1(first_entry_s1),
      .second_entry_s1(second_entry_s1),
      .labels(labels),
      .corr_table(corr_table),
      .load_s2(load_s2),
      .load_metrics(load_metrics),
      .run_s3(run_s3),
      .single_s3(single_s3),
      .metrics(metrics),
      .mid_metrics(mid_metrics),
      .next_mid_metrics(next_mid_metrics),
      .next_metrics(next_metrics)
  );

  always @(posedge clk) begin
    if (capture) begin
      captured_metrics <= capture_mid ? next_mid_metrics : next_metrics;
    end
  end

endmodule
