// Step layout from the puncture mask

module ftd_bm_layout (
    mask,
    c2,
    used,
    offset_r1,
    offset_r2,
    offset_r3,
    sent,
    tx
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam integer OUTPUTS = 4;
  localparam integer SENT_RS = 0;
  localparam integer SENT_R1 = 1;
  localparam integer SENT_R2 = 2;
  localparam integer SENT_R3 = 3;

  input wire [FTD_OUTS_REG-1:0] mask;
  input wire c2;
  output wire [FTD_BM_LANE_W-1:0] used;
  output wire [FTD_BM_LANE_W-1:0] offset_r1;
  output wire [FTD_BM_LANE_W-1:0] offset_r2;
  output wire [FTD_BM_LANE_W-1:0] offset_r3;
  output wire [OUTPUTS-1:0] sent;
  output wire [FTD_BM_TX_W-1:0] tx;

  wire [FTD_BM_LANE_W-1:0] rank_p1a;
  wire [FTD_BM_LANE_W-1:0] rank_p2a;
  wire [FTD_BM_LANE_W-1:0] rank_p3a;
  wire [FTD_BM_LANE_W-1:0] rank_p1b;
  wire [FTD_BM_LANE_W-1:0] rank_p2b;
  wire [FTD_BM_LANE_W-1:0] rank_p3b;

  // Rank each output within the phase
  assign rank_p1a = {2'b00, mask[FTD_BM_OUT_SYS]};
  assign rank_p2a = rank_p1a + {2'b00, mask[FTD_BM_OUT_P1A]};
  assign rank_p3a = rank_p2a + {2'b00, mask[FTD_BM_OUT_P2A]};
  assign rank_p1b = rank_p3a + {2'b00, mask[FTD_BM_OUT_P3A]};
  assign rank_p2b = rank_p1b + {2'b00, mask[FTD_BM_OUT_P1B]};
  assign rank_p3b = rank_p2b + {2'b00, mask[FTD_BM_OUT_P2B]};
  assign used = rank_p3b + {2'b00, mask[FTD_BM_OUT_P3B]};

  // Pick the constituent's outputs
  assign offset_r1 = c2 ? rank_p1b : rank_p1a;
  assign offset_r2 = c2 ? rank_p2b : rank_p2a;
  assign offset_r3 = c2 ? rank_p3b : rank_p3a;
  assign sent[SENT_RS] = !c2 && mask[FTD_BM_OUT_SYS];
  assign sent[SENT_R1] = c2 ? mask[FTD_BM_OUT_P1B] : mask[FTD_BM_OUT_P1A];
  assign sent[SENT_R2] = c2 ? mask[FTD_BM_OUT_P2B] : mask[FTD_BM_OUT_P2A];
  assign sent[SENT_R3] = c2 ? mask[FTD_BM_OUT_P3B] : mask[FTD_BM_OUT_P3A];
  assign tx = c2 ? {FTD_BM_TX_W{1'b0}} :
      {mask[FTD_BM_OUT_SYS], mask[FTD_BM_OUT_P1A], mask[FTD_BM_OUT_P2A], mask[FTD_BM_OUT_P3A]};

endmodule
