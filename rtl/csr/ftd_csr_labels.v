// Branch labels of one constituent

module ftd_csr_labels (
    poly,
    labels
);

  `include "ftd_defs.vh"

  localparam integer POLYS = 4;
  localparam integer HISTORY_W = FTD_POLY_W - 1;

  input wire [POLYS*FTD_POLY_W-1:0] poly;
  output wire [FTD_LABELS_W-1:0] labels;

  wire unused_feedback_lsb;
  wire [HISTORY_W-1:0] feedback;
  wire [FTD_POLY_W-1:0] forward_1;
  wire [FTD_POLY_W-1:0] forward_2;
  wire [FTD_POLY_W-1:0] forward_3;

  // The apply refuses a feedback polynomial without its D^0 term
  assign unused_feedback_lsb = poly[0];
  assign feedback = poly[1+:HISTORY_W];
  assign forward_1 = poly[1*FTD_POLY_W+:FTD_POLY_W];
  assign forward_2 = poly[2*FTD_POLY_W+:FTD_POLY_W];
  assign forward_3 = poly[3*FTD_POLY_W+:FTD_POLY_W];

  // Run one encoder step per branch (s, a) of the fixed butterfly
  genvar branch;
  generate
    for (branch = 0; branch < FTD_BRANCHES; branch = branch + 1) begin : g_branch
      localparam integer STATE_INT = branch / 2;
      localparam [HISTORY_W-1:0] STATE = STATE_INT[HISTORY_W-1:0];
      localparam INPUT_A = branch % 2;

      wire info_bit;
      wire parity_1;
      wire parity_2;
      wire parity_3;

      assign info_bit = (INPUT_A != 0) ^ (^(feedback & STATE));
      assign parity_1 = (forward_1[0] && (INPUT_A != 0)) ^ (^(forward_1[FTD_POLY_W-1:1] & STATE));
      assign parity_2 = (forward_2[0] && (INPUT_A != 0)) ^ (^(forward_2[FTD_POLY_W-1:1] & STATE));
      assign parity_3 = (forward_3[0] && (INPUT_A != 0)) ^ (^(forward_3[FTD_POLY_W-1:1] & STATE));

      assign labels[branch*FTD_LABEL_W+:FTD_LABEL_W] = {info_bit, parity_1, parity_2, parity_3};
    end
  endgenerate

endmodule
