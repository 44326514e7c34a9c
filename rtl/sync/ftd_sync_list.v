// Acquisition candidate list

module ftd_sync_list (
    clk,
    rst_n,
    ftd_sync_list_clear,
    ftd_sync_list_insert,
    ftd_sync_list_confirm,
    ftd_sync_list_fresh,
    ftd_sync_list_rel,
    ftd_sync_list_corr,
    ftd_sync_list_mag,
    ftd_sync_list_hit,
    ftd_sync_list_sum_mag,
    ftd_sync_list_sum_neg
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam integer SLOTS = FTD_CANDIDATES;
  localparam integer COUNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire ftd_sync_list_clear;
  input wire [1:0] ftd_sync_list_insert;
  input wire [1:0] ftd_sync_list_confirm;
  input wire [1:0] ftd_sync_list_fresh;
  input wire [2*FTD_REL_W-1:0] ftd_sync_list_rel;
  input wire [2*FTD_CORR_VAL_W-1:0] ftd_sync_list_corr;
  input wire [2*FTD_MAG_W-1:0] ftd_sync_list_mag;
  output reg [1:0] ftd_sync_list_hit;
  output reg [2*FTD_ACC_MAG_W-1:0] ftd_sync_list_sum_mag;
  output reg [1:0] ftd_sync_list_sum_neg;

  // Entries, strongest first
  reg [SLOTS-1:0] entry_valid;
  reg [FTD_MAG_W-1:0] entry_key[0:SLOTS-1];
  reg [FTD_REL_W-1:0] entry_rel[0:SLOTS-1];
  reg signed [FTD_ACC_W-1:0] entry_acc[0:SLOTS-1];

  // Confirmation
  reg [SLOTS-1:0] match[0:1];
  reg signed [FTD_ACC_W-1:0] picked;
  reg signed [FTD_ACC_W-1:0] sum[0:1];
  reg signed [FTD_ACC_W-1:0] sum_negated;
  reg unused_sign;
  reg signed [FTD_ACC_W-1:0] updated_acc[0:SLOTS-1];

  // Insertion
  reg [SLOTS-1:0] kept;
  reg [SLOTS-1:0] ahead_low;
  reg [SLOTS-1:0] ahead_high;
  reg [COUNT_W-1:0] count_low;
  reg [COUNT_W-1:0] count_high;
  reg [COUNT_W-1:0] place_low;
  reg [COUNT_W-1:0] place_high;
  reg [1:0] shift[0:SLOTS-1];
  reg insert_low;
  reg insert_high;
  reg low_first;
  reg [SLOTS-1:0] next_valid;
  reg [FTD_MAG_W-1:0] next_key[0:SLOTS-1];
  reg [FTD_REL_W-1:0] next_rel[0:SLOTS-1];
  reg signed [FTD_ACC_W-1:0] next_acc[0:SLOTS-1];

  wire [FTD_MAG_W-1:0] lane_mag[0:1];
  wire [FTD_REL_W-1:0] lane_rel[0:1];
  wire signed [FTD_CORR_VAL_W-1:0] lane_corr[0:1];

  assign lane_mag[0]  = ftd_sync_list_mag[FTD_MAG_W-1:0];
  assign lane_mag[1]  = ftd_sync_list_mag[2*FTD_MAG_W-1:FTD_MAG_W];
  assign lane_rel[0]  = ftd_sync_list_rel[FTD_REL_W-1:0];
  assign lane_rel[1]  = ftd_sync_list_rel[2*FTD_REL_W-1:FTD_REL_W];
  assign lane_corr[0] = ftd_sync_list_corr[FTD_CORR_VAL_W-1:0];
  assign lane_corr[1] = ftd_sync_list_corr[2*FTD_CORR_VAL_W-1:FTD_CORR_VAL_W];

  // Add each lane to the candidate it confirms
  always @(*) begin : b_confirm
    integer lane;
    integer slot;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      picked = {FTD_ACC_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        match[lane][slot] = entry_valid[slot] && !ftd_sync_list_fresh[0] &&
            !(lane == 1 && ftd_sync_list_fresh[1]) && ftd_sync_list_confirm[lane] &&
            entry_rel[slot] == lane_rel[lane];
        if (match[lane][slot]) picked = picked | entry_acc[slot];
      end
      sum[lane] = picked + {{(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[lane][FTD_CORR_VAL_W-1]}},
                            lane_corr[lane]};
      unused_sign = sum_negated[FTD_ACC_W-1];
      sum_negated = -picked - {{(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[lane][FTD_CORR_VAL_W-1]}},
                               lane_corr[lane]};
      ftd_sync_list_sum_neg[lane] = sum[lane][FTD_ACC_W-1];
      ftd_sync_list_sum_mag[lane*FTD_ACC_MAG_W+:FTD_ACC_MAG_W] = sum[lane][FTD_ACC_W-1] ?
          sum_negated[FTD_ACC_MAG_W-1:0] : sum[lane][FTD_ACC_MAG_W-1:0];
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      updated_acc[slot] = match[0][slot] ? sum[0] : (match[1][slot] ? sum[1] : entry_acc[slot]);
    end
  end

  // Merge up to two new offsets into the sorted list. An equal key never
  // passes an entry ahead of it, which keeps ties in offset order.
  always @(*) begin : b_merge
    integer slot;
    insert_low  = ftd_sync_list_insert[0] && !ftd_sync_list_fresh[1];
    insert_high = ftd_sync_list_insert[1];
    low_first   = lane_mag[0] >= lane_mag[1];
    count_low   = {COUNT_W{1'b0}};
    count_high  = {COUNT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      kept[slot] = entry_valid[slot] && !ftd_sync_list_fresh[0] && !ftd_sync_list_fresh[1];
      ahead_low[slot] = kept[slot] && entry_key[slot] >= lane_mag[0];
      ahead_high[slot] = kept[slot] && entry_key[slot] >= lane_mag[1];
      count_low = count_low + {{(COUNT_W - 1) {1'b0}}, ahead_low[slot]};
      count_high = count_high + {{(COUNT_W - 1) {1'b0}}, ahead_high[slot]};
      shift[slot] = {1'b0, insert_low && !ahead_low[slot]} +
          {1'b0, insert_high && !ahead_high[slot]};
    end
    place_low  = count_low + {{(COUNT_W - 1) {1'b0}}, insert_high && !low_first};
    place_high = count_high + {{(COUNT_W - 1) {1'b0}}, insert_low && low_first};

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      next_valid[slot] = 1'b0;
      next_key[slot]   = entry_key[slot];
      next_rel[slot]   = entry_rel[slot];
      next_acc[slot]   = updated_acc[slot];
      if (insert_low && place_low == slot[COUNT_W-1:0]) begin
        next_valid[slot] = 1'b1;
        next_key[slot] = lane_mag[0];
        next_rel[slot] = lane_rel[0];
        next_acc[slot] = {
          {(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[0][FTD_CORR_VAL_W-1]}}, lane_corr[0]
        };
      end else if (insert_high && place_high == slot[COUNT_W-1:0]) begin
        next_valid[slot] = 1'b1;
        next_key[slot] = lane_mag[1];
        next_rel[slot] = lane_rel[1];
        next_acc[slot] = {
          {(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[1][FTD_CORR_VAL_W-1]}}, lane_corr[1]
        };
      end else if (kept[slot] && shift[slot] == 2'd0) begin
        next_valid[slot] = 1'b1;
      end else begin
        if (slot >= 1) begin
          if (kept[slot-1] && shift[slot-1] == 2'd1) begin
            next_valid[slot] = 1'b1;
            next_key[slot]   = entry_key[slot-1];
            next_rel[slot]   = entry_rel[slot-1];
            next_acc[slot]   = updated_acc[slot-1];
          end
        end
        if (slot >= 2) begin
          if (kept[slot-2] && shift[slot-2] == 2'd2) begin
            next_valid[slot] = 1'b1;
            next_key[slot]   = entry_key[slot-2];
            next_rel[slot]   = entry_rel[slot-2];
            next_acc[slot]   = updated_acc[slot-2];
          end
        end
      end
    end

    // A candidate pushed out by this cycle's insert is no longer confirmed
    ftd_sync_list_hit[0] = |match[0];
    ftd_sync_list_hit[1] = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (match[1][slot] && slot + {30'd0, shift[slot]} < SLOTS) ftd_sync_list_hit[1] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {SLOTS{1'b0}};
    end else if (ftd_sync_list_clear) begin
      entry_valid <= {SLOTS{1'b0}};
    end else begin
      entry_valid <= next_valid;
    end
  end

  always @(posedge clk) begin : b_store
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      entry_key[slot] <= next_key[slot];
      entry_rel[slot] <= next_rel[slot];
      entry_acc[slot] <= next_acc[slot];
    end
  end

endmodule
