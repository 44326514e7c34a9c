// Acquisition candidate list

module ftd_sync_list #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_sync_list_clear,
    ftd_sync_list_insert,
    ftd_sync_list_confirm,
    ftd_sync_list_fresh,
    ftd_sync_list_rel,
    ftd_sync_list_corr,
    ftd_sync_list_mag,
    ftd_sync_list_offset,
    ftd_sync_list_offset_low,
    ftd_sync_list_sample_valid,
    ftd_sync_list_slot,
    ftd_sync_list_frame_len,
    ftd_sync_list_slot_valid,
    ftd_sync_list_conf_last,
    ftd_sync_list_best_valid,
    ftd_sync_list_best_rel,
    ftd_sync_list_done,
    ftd_sync_list_done_rel,
    ftd_sync_list_best_move,
    ftd_sync_list_best_lost,
    ftd_sync_list_done_lost,
    ftd_sync_list_sum_mag,
    ftd_sync_list_sum_neg
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam integer SLOTS = FTD_CANDIDATES;
  localparam integer COUNT_W = 4;
  localparam integer CODE_SLOTS = FTD_CODE_SLOTS;
  localparam integer CONF_DONE_W = FTD_INTERVAL_W;
  localparam integer CHAIN_W = FTD_CW_W + FTD_INTERVAL_W;
  localparam [1:0] LANE_USED = {1'b1, LANES > 1};
  localparam [CHAIN_W-1:0] SAMPLE_AHEAD = FTD_SLOT_SAMPLE_AHEAD[CHAIN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ftd_sync_list_clear;
  input wire [1:0] ftd_sync_list_insert;
  input wire [1:0] ftd_sync_list_confirm;
  input wire [1:0] ftd_sync_list_fresh;
  input wire [2*FTD_REL_W-1:0] ftd_sync_list_rel;
  input wire [2*FTD_CORR_VAL_W-1:0] ftd_sync_list_corr;
  input wire [2*FTD_MAG_W-1:0] ftd_sync_list_mag;
  input wire [CHAIN_W-1:0] ftd_sync_list_offset;
  input wire [CHAIN_W-1:0] ftd_sync_list_offset_low;
  input wire [1:0] ftd_sync_list_sample_valid;
  input wire ftd_sync_list_slot;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_sync_list_frame_len;
  input wire [CODE_SLOTS-1:0] ftd_sync_list_slot_valid;
  input wire [CONF_DONE_W-1:0] ftd_sync_list_conf_last;
  input wire ftd_sync_list_best_valid;
  input wire [FTD_REL_W-1:0] ftd_sync_list_best_rel;
  output reg [1:0] ftd_sync_list_done;
  output reg [2*FTD_REL_W-1:0] ftd_sync_list_done_rel;
  output reg [1:0] ftd_sync_list_best_move;
  output reg [1:0] ftd_sync_list_best_lost;
  output reg [1:0] ftd_sync_list_done_lost;
  output reg [2*FTD_ACC_MAG_W-1:0] ftd_sync_list_sum_mag;
  output reg [1:0] ftd_sync_list_sum_neg;

  // Entries, strongest first
  reg [SLOTS-1:0] entry_valid;
  reg [FTD_MAG_W-1:0] entry_key[0:SLOTS-1];
  reg [FTD_REL_W-1:0] entry_rel[0:SLOTS-1];
  reg signed [FTD_ACC_W-1:0] entry_acc[0:SLOTS-1];

  // Chain of each entry
  // Offsets keep their low CHAIN_W bits, which covers a whole attempt of
  // four B_max, so no compare can alias within one attempt. Until the slot
  // is sampled, entry_next holds the sample offset, SAMPLE_AHEAD past the
  // marker, so one compare serves both steps and no marker is stored.
  reg [CHAIN_W-1:0] entry_next[0:SLOTS-1];
  reg [CONF_DONE_W-1:0] entry_count[0:SLOTS-1];
  reg [SLOTS-1:0] entry_sampled;
  reg [SLOTS-1:0] entry_armed;
  reg [SLOTS-1:0] entry_dropped;
  reg [SLOTS-1:0] entry_slot;

  // Confirmation
  reg [1:0] lane_open;
  reg [SLOTS-1:0] reached[0:1];
  reg [SLOTS-1:0] match[0:1];
  reg signed [FTD_ACC_W-1:0] picked;
  reg signed [FTD_ACC_W-1:0] sum[0:1];
  reg signed [FTD_ACC_W-1:0] sum_negated;
  reg unused_sign;
  reg [SLOTS-1:0] done_hit[0:1];
  reg [SLOTS-1:0] done_first[0:1];
  reg done_seen;
  reg signed [FTD_ACC_W-1:0] entry_corr;
  reg signed [FTD_ACC_W-1:0] updated_acc[0:SLOTS-1];
  reg [SLOTS-1:0] move[0:1];
  reg [SLOTS-1:0] complete;
  reg [SLOTS-1:0] sample_hit;
  reg [SLOTS-1:0] sample_low;
  reg [SLOTS-1:0] sample_high;
  reg [SLOTS-1:0] drop_low;
  reg [SLOTS-1:0] drop_high;
  reg [CHAIN_W-1:0] updated_next[0:SLOTS-1];
  reg [CONF_DONE_W-1:0] updated_count[0:SLOTS-1];
  reg [SLOTS-1:0] updated_sampled;
  reg [SLOTS-1:0] updated_armed;
  reg [SLOTS-1:0] updated_dropped;
  reg [SLOTS-1:0] updated_slot;
  reg [CHAIN_W-1:0] chain_step[0:CODE_SLOTS-1];
  wire slot_invalid;
  wire [CHAIN_W-1:0] lane_sample[0:1];
  reg [SLOTS-1:0] at_low;
  reg [SLOTS-1:0] at_high;

  // Insertion
  reg [SLOTS-1:0] kept;
  reg [SLOTS-1:0] pushed_low;
  reg [SLOTS-1:0] pushed_high;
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
  reg [CHAIN_W-1:0] next_next[0:SLOTS-1];
  reg [CONF_DONE_W-1:0] next_count[0:SLOTS-1];
  reg [SLOTS-1:0] next_sampled;
  reg [SLOTS-1:0] next_armed;
  reg [SLOTS-1:0] next_dropped;
  reg [SLOTS-1:0] next_slot;

  wire [FTD_MAG_W-1:0] lane_mag[0:1];
  wire [FTD_REL_W-1:0] lane_rel[0:1];
  wire signed [FTD_CORR_VAL_W-1:0] lane_corr[0:1];
  wire [CHAIN_W-1:0] lane_offset[0:1];
  wire [FTD_CW_W-1:0] slot_frame_len[0:CODE_SLOTS-1];

  assign lane_mag[0] = ftd_sync_list_mag[FTD_MAG_W-1:0];
  assign lane_mag[1] = ftd_sync_list_mag[2*FTD_MAG_W-1:FTD_MAG_W];
  assign lane_rel[0] = ftd_sync_list_rel[FTD_REL_W-1:0];
  assign lane_rel[1] = ftd_sync_list_rel[2*FTD_REL_W-1:FTD_REL_W];
  assign lane_corr[0] = ftd_sync_list_corr[FTD_CORR_VAL_W-1:0];
  assign lane_corr[1] = ftd_sync_list_corr[2*FTD_CORR_VAL_W-1:FTD_CORR_VAL_W];
  assign lane_offset[1] = ftd_sync_list_offset;
  assign lane_offset[0] = ftd_sync_list_offset_low;
  assign slot_frame_len[0] = ftd_sync_list_frame_len[FTD_CW_W-1:0];
  assign slot_frame_len[1] = ftd_sync_list_frame_len[2*FTD_CW_W-1:FTD_CW_W];

  assign lane_sample[0] = lane_offset[0] + SAMPLE_AHEAD;
  assign lane_sample[1] = lane_offset[1] + SAMPLE_AHEAD;

  // Hold the step from the sample offset to the next marker of each slot.
  // It follows the profile every cycle, so it needs no reset.
  always @(posedge clk) begin : b_steps
    integer slot;
    for (slot = 0; slot < CODE_SLOTS; slot = slot + 1) begin
      chain_step[slot] <= {{(CHAIN_W - FTD_CW_W) {1'b0}}, slot_frame_len[slot]} - SAMPLE_AHEAD;
    end
  end

  // Judge the sampled slot in the cycle of its sample
  // The step is armed a cycle later from the registered lengths, which
  // follow the same apply, so a slot applied alone never arms an entry with
  // the step of its old profile.
  assign slot_invalid = !ftd_sync_list_slot_valid[ftd_sync_list_slot];

  // Compare every entry's next offset with both lanes
  always @(*) begin : b_compare
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      at_low[slot]  = entry_next[slot] == lane_offset[0];
      at_high[slot] = entry_next[slot] == lane_offset[1];
    end
  end

  // Add each lane to the candidates it confirms
  // Chains of different start offsets meet at the same marker once the
  // slots differ in B, so every entry adds to its own sum. The lane's sum
  // reports the completing entry that is first in the list. It is picked on
  // the stored chains alone, and the lane's own terms, which come late from
  // the attempt walk, gate only the matches. A sum without a match is never
  // used.
  always @(*) begin : b_confirm
    integer lane;
    integer slot;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      lane_open[lane] = !ftd_sync_list_fresh[0] && !(lane == 1 && ftd_sync_list_fresh[1]) &&
          ftd_sync_list_confirm[lane];
      picked = {FTD_ACC_W{1'b0}};
      done_seen = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        complete[slot] = entry_count[slot] == ftd_sync_list_conf_last;
        reached[lane][slot] = LANE_USED[lane] && entry_valid[slot] && entry_armed[slot] &&
            (lane == 0 ? at_low[slot] : at_high[slot]);
        match[lane][slot] = lane_open[lane] && reached[lane][slot] && !complete[slot];
        move[lane][slot] = lane_open[lane] && reached[lane][slot] && complete[slot];
        done_hit[lane][slot] = reached[lane][slot] && !complete[slot] &&
            entry_count[slot] + 1'b1 == ftd_sync_list_conf_last;
        done_first[lane][slot] = done_hit[lane][slot] && !done_seen;
        done_seen = done_seen || done_hit[lane][slot];
        if (done_first[lane][slot]) picked = picked | entry_acc[slot];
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
      entry_corr = reached[0][slot] ?
          {{(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[0][FTD_CORR_VAL_W-1]}}, lane_corr[0]} :
          {{(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[1][FTD_CORR_VAL_W-1]}}, lane_corr[1]};
      updated_acc[slot] = match[0][slot] || match[1][slot] ? entry_acc[slot] + entry_corr :
          entry_acc[slot];
    end
  end

  // Step each chain to its next marker
  // A candidate that meets a slot that is not valid is dropped at the
  // sample. It keeps its place in the list, so the sorted order needs no gap
  // removal, but it never confirms or moves again, even if the slot is
  // applied later.
  always @(*) begin : b_chain
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      sample_low[slot] = !entry_sampled[slot] && ftd_sync_list_sample_valid[0] && at_low[slot];
      sample_high[slot] = !entry_sampled[slot] && ftd_sync_list_sample_valid[1] && at_high[slot];
      sample_hit[slot] = sample_low[slot] || sample_high[slot];
      drop_low[slot] = sample_low[slot] && slot_invalid;
      drop_high[slot] = sample_high[slot] && slot_invalid;
      updated_next[slot] = entry_next[slot];
      updated_count[slot] = entry_count[slot];
      updated_sampled[slot] = entry_sampled[slot] || sample_hit[slot];
      updated_armed[slot] = entry_armed[slot];
      updated_dropped[slot] = entry_dropped[slot] || (sample_hit[slot] && slot_invalid);
      updated_slot[slot] = sample_hit[slot] ? ftd_sync_list_slot : entry_slot[slot];
      if (entry_sampled[slot] && !entry_armed[slot] && !entry_dropped[slot]) begin
        updated_next[slot]  = entry_next[slot] + chain_step[entry_slot[slot]];
        updated_armed[slot] = 1'b1;
      end
      if (match[0][slot] || move[0][slot]) begin
        updated_next[slot] = lane_sample[0];
      end else if (match[1][slot] || move[1][slot]) begin
        updated_next[slot] = lane_sample[1];
      end
      if (match[0][slot] || match[1][slot]) begin
        updated_count[slot] = entry_count[slot] + 1'b1;
      end
      if (match[0][slot] || move[0][slot] || match[1][slot] || move[1][slot]) begin
        updated_sampled[slot] = 1'b0;
        updated_armed[slot]   = 1'b0;
      end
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

    // Find the entries pushed out of the list, by the low offset's insert,
    // which comes first, or by the high one's
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      pushed_low[slot]  = slot == SLOTS - 1 && kept[slot] && insert_low && !ahead_low[slot];
      pushed_high[slot] = kept[slot] && slot + {30'd0, shift[slot]} >= SLOTS && !pushed_low[slot];
    end
    place_low  = count_low + {{(COUNT_W - 1) {1'b0}}, insert_high && !low_first};
    place_high = count_high + {{(COUNT_W - 1) {1'b0}}, insert_low && low_first};

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      next_valid[slot] = 1'b0;
      next_key[slot] = entry_key[slot];
      next_rel[slot] = entry_rel[slot];
      next_acc[slot] = updated_acc[slot];
      next_next[slot] = updated_next[slot];
      next_count[slot] = updated_count[slot];
      next_sampled[slot] = updated_sampled[slot];
      next_armed[slot] = updated_armed[slot];
      next_dropped[slot] = updated_dropped[slot];
      next_slot[slot] = updated_slot[slot];
      if (insert_low && place_low == slot[COUNT_W-1:0]) begin
        next_valid[slot] = 1'b1;
        next_key[slot] = lane_mag[0];
        next_rel[slot] = lane_rel[0];
        next_acc[slot] = {
          {(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[0][FTD_CORR_VAL_W-1]}}, lane_corr[0]
        };
        next_next[slot] = lane_sample[0];
        next_count[slot] = {CONF_DONE_W{1'b0}};
        next_sampled[slot] = 1'b0;
        next_armed[slot] = 1'b0;
        next_dropped[slot] = 1'b0;
      end else if (insert_high && place_high == slot[COUNT_W-1:0]) begin
        next_valid[slot] = 1'b1;
        next_key[slot] = lane_mag[1];
        next_rel[slot] = lane_rel[1];
        next_acc[slot] = {
          {(FTD_ACC_W - FTD_CORR_VAL_W) {lane_corr[1][FTD_CORR_VAL_W-1]}}, lane_corr[1]
        };
        next_next[slot] = lane_sample[1];
        next_count[slot] = {CONF_DONE_W{1'b0}};
        next_sampled[slot] = 1'b0;
        next_armed[slot] = 1'b0;
        next_dropped[slot] = 1'b0;
      end else if (kept[slot] && shift[slot] == 2'd0) begin
        next_valid[slot] = 1'b1;
      end else begin
        if (slot >= 1) begin
          if (kept[slot-1] && shift[slot-1] == 2'd1) begin
            next_valid[slot] = 1'b1;
            next_key[slot] = entry_key[slot-1];
            next_rel[slot] = entry_rel[slot-1];
            next_acc[slot] = updated_acc[slot-1];
            next_next[slot] = updated_next[slot-1];
            next_count[slot] = updated_count[slot-1];
            next_sampled[slot] = updated_sampled[slot-1];
            next_armed[slot] = updated_armed[slot-1];
            next_dropped[slot] = updated_dropped[slot-1];
            next_slot[slot] = updated_slot[slot-1];
          end
        end
        if (slot >= 2) begin
          if (kept[slot-2] && shift[slot-2] == 2'd2) begin
            next_valid[slot] = 1'b1;
            next_key[slot] = entry_key[slot-2];
            next_rel[slot] = entry_rel[slot-2];
            next_acc[slot] = updated_acc[slot-2];
            next_next[slot] = updated_next[slot-2];
            next_count[slot] = updated_count[slot-2];
            next_sampled[slot] = updated_sampled[slot-2];
            next_armed[slot] = updated_armed[slot-2];
            next_dropped[slot] = updated_dropped[slot-2];
            next_slot[slot] = updated_slot[slot-2];
          end
        end
      end
    end

    // Report completions, moves and losses of the best record's entry
    // A candidate pushed out by the low offset's insert is no longer
    // confirmed by the high offset. One that completes and is then pushed
    // out in the same cycle is reported as lost. Entries are pushed out from
    // the end of the list, so the first completing entry is pushed out only
    // when every other one is.
    ftd_sync_list_done = 2'b00;
    ftd_sync_list_done_rel = {2 * FTD_REL_W{1'b0}};
    ftd_sync_list_done_lost = 2'b00;
    ftd_sync_list_best_move = 2'b00;
    ftd_sync_list_best_lost = 2'b00;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (lane_open[0] && done_first[0][slot]) begin
        ftd_sync_list_done[0] = 1'b1;
        ftd_sync_list_done_rel[FTD_REL_W-1:0] = entry_rel[slot];
        ftd_sync_list_done_lost[0] = pushed_low[slot] || pushed_high[slot];
      end
      if (lane_open[1] && done_first[1][slot] && !pushed_low[slot]) begin
        ftd_sync_list_done[1] = 1'b1;
        ftd_sync_list_done_rel[2*FTD_REL_W-1:FTD_REL_W] = entry_rel[slot];
        ftd_sync_list_done_lost[1] = pushed_high[slot];
      end
      if (ftd_sync_list_best_valid && entry_valid[slot] && entry_rel[slot] == ftd_sync_list_best_rel) begin
        if (move[0][slot]) ftd_sync_list_best_move[0] = 1'b1;
        if (move[1][slot]) ftd_sync_list_best_move[1] = 1'b1;
        if (drop_low[slot] || pushed_low[slot]) ftd_sync_list_best_lost[0] = 1'b1;
        if (drop_high[slot] || pushed_high[slot]) ftd_sync_list_best_lost[1] = 1'b1;
      end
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
      entry_next[slot] <= next_next[slot];
      entry_count[slot] <= next_count[slot];
      entry_sampled[slot] <= next_sampled[slot];
      entry_armed[slot] <= next_armed[slot];
      entry_dropped[slot] <= next_dropped[slot];
      entry_slot[slot] <= next_slot[slot];
    end
  end

endmodule
