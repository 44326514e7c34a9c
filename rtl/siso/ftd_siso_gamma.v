// Branch metric pipeline

module ftd_siso_gamma #(
    parameter FORWARD = 1
) (
    clk,
    enable,
    c2,
    entry_s1,
    labels,
    branch_0_s3,
    branch_1_s3,
    branch_diff_s3
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  input wire clk;
  input wire enable;
  input wire c2;
  // verilator lint_off UNUSEDSIGNAL
  // The upper side bits hold tx or the extrinsic address, which no branch
  // metric uses
  input wire [FTD_SISO_ENTRY_W-1:0] entry_s1;
  // verilator lint_on UNUSEDSIGNAL
  input wire [FTD_LABELS_W-1:0] labels;
  output reg [FTD_SISO_BRANCH_VEC_W-1:0] branch_0_s3;
  output reg [FTD_SISO_BRANCH_VEC_W-1:0] branch_1_s3;
  output reg [FTD_SISO_GDIFF_VEC_W-1:0] branch_diff_s3;

  wire signed [FTD_EXT_W-1:0] apri;
  wire signed [FTD_LLR_W-1:0] rs;
  wire signed [FTD_LLR_W-1:0] r1;
  wire signed [FTD_LLR_W-1:0] r2;
  wire signed [FTD_LLR_W-1:0] r3;
  wire signed [FTD_SISO_GAMMA_W-1:0] a_sum;
  wire signed [FTD_SISO_GAMMA_W-1:0] apri_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] rs_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] r1_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] r2_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] r3_ext;

  // Unpack the entry
  // The side field holds rs in constituent-1 halves only.
  assign apri = entry_s1[FTD_SISO_APRI_LSB+:FTD_EXT_W];
  assign r1 = entry_s1[FTD_SISO_R1_LSB+:FTD_LLR_W];
  assign r2 = entry_s1[FTD_SISO_R2_LSB+:FTD_LLR_W];
  assign r3 = entry_s1[FTD_SISO_R3_LSB+:FTD_LLR_W];
  assign rs = c2 ? {FTD_LLR_W{1'b0}} : entry_s1[FTD_SISO_SIDE_LSB+FTD_SISO_SIDE_RS_LSB+:FTD_LLR_W];

  // Widen the step values and add the a-priori
  assign apri_ext = {{(FTD_SISO_GAMMA_W - FTD_EXT_W) {apri[FTD_EXT_W-1]}}, apri};
  assign rs_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {rs[FTD_LLR_W-1]}}, rs};
  assign r1_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {r1[FTD_LLR_W-1]}}, r1};
  assign r2_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {r2[FTD_LLR_W-1]}}, r2};
  assign r3_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {r3[FTD_LLR_W-1]}}, r3};
  assign a_sum = apri_ext + rs_ext;

  // Register the step values
  reg signed [FTD_SISO_GAMMA_W-1:0] a_sum_s2;
  reg signed [FTD_SISO_GAMMA_W-1:0] r1_s2;
  reg signed [FTD_SISO_GAMMA_W-1:0] r2_s2;
  reg signed [FTD_SISO_GAMMA_W-1:0] r3_s2;

  always @(posedge clk) begin
    if (enable) begin
      a_sum_s2 <= a_sum;
      r1_s2 <= r1_ext;
      r2_s2 <= r2_ext;
      r3_s2 <= r3_ext;
    end
  end

  // Form the two incoming branches of every state and their difference
  // Each branch sums the step values with the signs of its label, which costs
  // fewer cells than forming all 16 label codes and selecting two.
  genvar state;
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_state
      localparam integer BRANCH_0 = FORWARD ? state : 2 * state;
      localparam integer BRANCH_1 = FORWARD ? state + FTD_STATES : 2 * state + 1;
      wire [FTD_LABEL_W-1:0] label_0;
      wire [FTD_LABEL_W-1:0] label_1;
      wire signed [FTD_SISO_GAMMA_W-1:0] gamma_0;
      wire signed [FTD_SISO_GAMMA_W-1:0] gamma_1;
      wire signed [FTD_SISO_GDIFF_W-1:0] gamma_diff;

      assign label_0 = labels[BRANCH_0*FTD_LABEL_W+:FTD_LABEL_W];
      assign label_1 = labels[BRANCH_1*FTD_LABEL_W+:FTD_LABEL_W];
      assign gamma_0 = (label_0[3] ? -a_sum_s2 : a_sum_s2) + (label_0[2] ? -r1_s2 : r1_s2) +
          (label_0[1] ? -r2_s2 : r2_s2) + (label_0[0] ? -r3_s2 : r3_s2);
      assign gamma_1 = (label_1[3] ? -a_sum_s2 : a_sum_s2) + (label_1[2] ? -r1_s2 : r1_s2) +
          (label_1[1] ? -r2_s2 : r2_s2) + (label_1[0] ? -r3_s2 : r3_s2);
      assign gamma_diff = gamma_0 - gamma_1;

      always @(posedge clk) begin
        if (enable) begin
          branch_0_s3[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W] <= gamma_0;
          branch_1_s3[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W] <= gamma_1;
          branch_diff_s3[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W] <= gamma_diff;
        end
      end
    end
  endgenerate

endmodule
