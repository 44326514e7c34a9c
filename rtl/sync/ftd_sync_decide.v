// Acquisition and tracking decisions

module ftd_sync_decide #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_csr_apply_shared,
    ftd_csr_conf_count,
    ftd_csr_miss_limit,
    ftd_csr_acq_thresh,
    ftd_sync_acq_len,
    ftd_sync_frame_len,
    ftd_sync_slot_valid,
    ftd_sync_restart_valid,
    ftd_sync_lane_valid,
    ftd_sync_lane_offset,
    ftd_sync_lane_offset_low,
    ftd_sync_lane_corr,
    ftd_sync_lane_mag,
    ftd_sync_lane_strong,
    ftd_sync_lane_energy,
    ftd_sync_lane_start,
    ftd_sync_lane_window,
    ftd_sync_lane_wrel,
    ftd_sync_lane_time,
    ftd_sync_lane_flush,
    ftd_sync_lane_slot,
    ftd_sync_mode,
    ftd_sync_ev_lock,
    ftd_sync_ev_decide,
    ftd_sync_ev_located,
    ftd_sync_ev_loss,
    ftd_sync_ev_rel,
    ftd_sync_ev_early,
    ftd_sync_ev_early_offset,
    ftd_sync_ev_restart,
    ftd_sync_ev_flush,
    ftd_sync_best_offset,
    ftd_sync_best_mag,
    ftd_sync_best_neg,
    ftd_sync_best_time,
    ftd_sync_best_slot,
    ftd_sync_best_sampled,
    ftd_sync_best_moved,
    ftd_sync_peak_mag,
    ftd_sync_peak_neg,
    ftd_sync_peak_energy,
    ftd_sync_peak_time,
    ftd_sync_center_time
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam [FTD_MODE_W-1:0] MODE_IDLE = FTD_MODE_IDLE[FTD_MODE_W-1:0];
  localparam [FTD_MODE_W-1:0] MODE_WAIT = FTD_MODE_WAIT[FTD_MODE_W-1:0];
  localparam [FTD_MODE_W-1:0] MODE_ACQ = FTD_MODE_ACQ[FTD_MODE_W-1:0];
  localparam [FTD_MODE_W-1:0] MODE_TRACK = FTD_MODE_TRACK[FTD_MODE_W-1:0];
  localparam [FTD_WREL_W-1:0] WREL_CENTER = FTD_TRACK_HALF[FTD_WREL_W-1:0];
  localparam [FTD_WREL_W-1:0] WREL_END = FTD_WIN_SPAN[FTD_WREL_W-1:0];
  localparam [1:0] LANE_USED = {1'b1, LANES > 1};
  localparam [FTD_SYMIDX_W-1:0] LANE_SPAN = LANES - 1;
  localparam [FTD_SYMIDX_W-1:0] SAMPLE_AHEAD = FTD_SLOT_SAMPLE_AHEAD;
  localparam integer CODE_SLOTS = FTD_CODE_SLOTS;
  localparam integer CHAIN_W = FTD_CW_W + FTD_INTERVAL_W;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply_shared;
  input wire [FTD_CONF_W-1:0] ftd_csr_conf_count;
  input wire [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  input wire [FTD_ACC_W-1:0] ftd_csr_acq_thresh;
  input wire [FTD_CW_W-1:0] ftd_sync_acq_len;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_sync_frame_len;
  input wire [CODE_SLOTS-1:0] ftd_sync_slot_valid;
  input wire ftd_sync_restart_valid;
  input wire [1:0] ftd_sync_lane_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_lane_offset;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_lane_offset_low;
  input wire [2*FTD_CORR_VAL_W-1:0] ftd_sync_lane_corr;
  input wire [2*FTD_MAG_W-1:0] ftd_sync_lane_mag;
  input wire [1:0] ftd_sync_lane_strong;
  input wire [2*FTD_ENERGY_W-1:0] ftd_sync_lane_energy;
  input wire [1:0] ftd_sync_lane_start;
  input wire [1:0] ftd_sync_lane_window;
  input wire [2*FTD_WREL_W-1:0] ftd_sync_lane_wrel;
  input wire [FTD_TIME_W-1:0] ftd_sync_lane_time;
  input wire ftd_sync_lane_flush;
  input wire ftd_sync_lane_slot;
  output reg [FTD_MODE_W-1:0] ftd_sync_mode;
  output reg ftd_sync_ev_lock;
  output reg ftd_sync_ev_decide;
  output reg ftd_sync_ev_located;
  output reg ftd_sync_ev_loss;
  output reg [FTD_WREL_W-1:0] ftd_sync_ev_rel;
  output reg ftd_sync_ev_early;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_ev_early_offset;
  output reg ftd_sync_ev_restart;
  output reg ftd_sync_ev_flush;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_best_offset;
  output reg [FTD_ACC_MAG_W-1:0] ftd_sync_best_mag;
  output reg ftd_sync_best_neg;
  output reg [FTD_TIME_W-1:0] ftd_sync_best_time;
  output reg ftd_sync_best_slot;
  output reg ftd_sync_best_sampled;
  output reg ftd_sync_best_moved;
  output reg [FTD_MAG_W-1:0] ftd_sync_peak_mag;
  output reg ftd_sync_peak_neg;
  output reg [FTD_ENERGY_W-1:0] ftd_sync_peak_energy;
  output reg [FTD_TIME_W-1:0] ftd_sync_peak_time;
  output reg [FTD_TIME_W-1:0] ftd_sync_center_time;

  // Attempt position and records
  reg [FTD_REL_W-1:0] acq_rel;
  reg [FTD_INTERVAL_W-1:0] acq_interval;
  reg [FTD_MISS_W-1:0] miss_count;
  reg best_valid;
  reg best_ge;
  reg best_lost;
  wire best_early;
  reg peak_valid;
  reg peak_ge;
  reg [FTD_WREL_W-1:0] peak_rel;
  reg window_seen;
  reg [1:0] window_stale;
  wire [FTD_SYMIDX_W-1:0] sample_marker;
  wire [FTD_SYMIDX_W-1:0] best_sample_gap;
  wire best_sample_hit;

  // Lane views
  wire [1:0] lane_valid;
  wire [1:0] lane_window;
  wire [FTD_SYMIDX_W-1:0] lane_offset[0:1];
  wire signed [FTD_CORR_VAL_W-1:0] lane_corr[0:1];
  wire [FTD_MAG_W-1:0] lane_mag[0:1];
  wire [FTD_ENERGY_W-1:0] lane_energy[0:1];
  wire [FTD_WREL_W-1:0] lane_wrel[0:1];
  wire [FTD_CONF_W-1:0] conf_less_one;
  reg [FTD_INTERVAL_W-1:0] last_interval;
  wire unused_conf_bit;
  reg [FTD_REL_W-1:0] last_rel;
  reg [FTD_REL_W-1:0] best_rel;
  wire [FTD_MISS_W:0] miss_after;
  wire miss_at_limit;

  // Walk through the lanes
  reg [FTD_MODE_W-1:0] mode_walk;
  reg [FTD_REL_W-1:0] rel_walk;
  reg [FTD_INTERVAL_W-1:0] interval_walk;
  reg [1:0] lane_acq;
  reg [1:0] lane_fresh;
  reg [1:0] lane_insert;
  reg [1:0] lane_last;
  reg [1:0] lane_end;
  reg interval_over;
  reg [1:0] lane_decide;
  reg [2*FTD_REL_W-1:0] lane_rel;

  // Candidate list
  wire [2*FTD_ACC_MAG_W-1:0] list_sum_mag;
  wire [1:0] list_sum_neg;
  wire [1:0] list_done;
  wire [2*FTD_REL_W-1:0] list_done_rel;
  wire [1:0] list_best_move;
  wire [1:0] list_best_lost;
  wire [1:0] list_done_lost;
  wire list_clear;

  // Best complete candidate
  reg [1:0] final_value;
  reg [FTD_ACC_MAG_W-1:0] value_mag[0:1];
  reg [1:0] value_neg;
  reg [1:0] value_ge;
  reg [1:0] value_lost;
  reg [FTD_REL_W-1:0] value_rel[0:1];
  reg move_low;
  reg move_high;
  reg [FTD_SYMIDX_W-1:0] move_offset;
  reg base_valid_low;
  reg base_valid_high;
  reg take_best_low;
  reg take_best_high;
  reg after_low_valid;
  reg after_low_ge;
  reg after_low_lost;
  reg after_high_valid;
  reg after_high_ge;
  reg after_high_lost;
  reg lock_low;
  reg lock_high;
  reg fail_low;
  reg fail_high;
  reg high_real;
  reg best_change_low;
  reg best_change_high;
  reg follow_low;
  reg follow_high;

  // Window peak
  reg take_peak_low;
  reg take_peak_high;
  reg peak_low_valid;
  reg peak_low_ge;
  reg [FTD_WREL_W-1:0] peak_low_rel;
  reg peak_high_valid;
  reg peak_high_ge;
  reg [FTD_WREL_W-1:0] peak_high_rel;
  reg located_low;
  reg located_high;
  reg loss_low;
  reg loss_high;

  // Stream end
  wire cut;
  wire located_cut;
  wire window_now;
  wire window_drop;

  // Next state
  reg [FTD_MODE_W-1:0] mode_next;
  reg best_valid_next;
  reg peak_valid_next;

  // Drop the low lane of a one-lane build, which is never valid
  // The frame stage drops or replaces its window in the cycle after the
  // event, so the lanes of the next two cycles were stamped with the old
  // window, and their window flags are dropped.
  assign lane_valid = ftd_sync_lane_valid & LANE_USED;
  assign lane_window = ftd_sync_lane_window & LANE_USED & {2{window_stale == 2'b00}};

  assign lane_offset[1] = ftd_sync_lane_offset;
  assign lane_offset[0] = ftd_sync_lane_offset_low;
  assign lane_corr[0] = ftd_sync_lane_corr[FTD_CORR_VAL_W-1:0];
  assign lane_corr[1] = ftd_sync_lane_corr[2*FTD_CORR_VAL_W-1:FTD_CORR_VAL_W];
  assign lane_mag[0] = ftd_sync_lane_mag[FTD_MAG_W-1:0];
  assign lane_mag[1] = ftd_sync_lane_mag[2*FTD_MAG_W-1:FTD_MAG_W];
  assign lane_energy[0] = ftd_sync_lane_energy[FTD_ENERGY_W-1:0];
  assign lane_energy[1] = ftd_sync_lane_energy[2*FTD_ENERGY_W-1:FTD_ENERGY_W];
  assign lane_wrel[0] = ftd_sync_lane_wrel[FTD_WREL_W-1:0];
  assign lane_wrel[1] = ftd_sync_lane_wrel[2*FTD_WREL_W-1:FTD_WREL_W];
  assign conf_less_one = ftd_csr_conf_count - 1'b1;
  assign unused_conf_bit = conf_less_one[FTD_CONF_W-1];
  assign miss_after = {1'b0, miss_count} + 1'b1;
  assign miss_at_limit = miss_after >= {1'b0, ftd_csr_miss_limit};

  // Hold the last interval and offset of an attempt. They follow the profile
  // every cycle, so they need no reset.
  always @(posedge clk) begin
    last_interval <= conf_less_one[FTD_INTERVAL_W-1:0];
    last_rel <= ftd_sync_acq_len - 1'b1;
  end

  // Place each lane in the attempt. After a lane ends an attempt or decides
  // a marker, the next lane is taken as the start of a new attempt, and that
  // guess is dropped below if the lane turned out to lock or locate.
  // An interval ends at the first lane at or past its last offset, because
  // an apply of one slot alone can lower B_max below the offsets it covered.
  always @(*) begin : b_walk
    integer lane;
    mode_walk = ftd_sync_mode;
    rel_walk = acq_rel;
    interval_walk = acq_interval;
    interval_over = 1'b0;
    lane_acq = 2'b00;
    lane_fresh = 2'b00;
    lane_insert = 2'b00;
    lane_last = 2'b00;
    lane_end = 2'b00;
    lane_decide = 2'b00;
    lane_rel = {2 * FTD_REL_W{1'b0}};
    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (lane_valid[lane]) begin
        if (mode_walk == MODE_WAIT && ftd_sync_lane_start[lane]) begin
          mode_walk = MODE_ACQ;
          rel_walk = {FTD_REL_W{1'b0}};
          interval_walk = {FTD_INTERVAL_W{1'b0}};
          lane_fresh[lane] = 1'b1;
        end
        if (mode_walk == MODE_ACQ) begin
          lane_acq[lane] = 1'b1;
          lane_rel[lane*FTD_REL_W+:FTD_REL_W] = rel_walk;
          lane_insert[lane] = interval_walk == {FTD_INTERVAL_W{1'b0}};
          lane_last[lane] = interval_walk == last_interval;
          interval_over = rel_walk >= last_rel;
          lane_end[lane] = lane_last[lane] && interval_over;
          if (interval_over) begin
            rel_walk = {FTD_REL_W{1'b0}};
            interval_walk = interval_walk + 1'b1;
          end else begin
            rel_walk = rel_walk + 1'b1;
          end
          if (lane_end[lane]) begin
            interval_walk = {FTD_INTERVAL_W{1'b0}};
            if (lane == 0) lane_fresh[1] = 1'b1;
          end
        end else if (mode_walk == MODE_TRACK && lane_window[lane] &&
                     lane_wrel[lane] == WREL_END) begin
          lane_decide[lane] = 1'b1;
          mode_walk = MODE_ACQ;
          rel_walk = {FTD_REL_W{1'b0}};
          interval_walk = {FTD_INTERVAL_W{1'b0}};
          if (lane == 0) lane_fresh[1] = 1'b1;
        end
      end
    end
  end

  // Clear the high lane's insert too when the low lane locked or kept the
  // lock, since the attempt that it guessed never starts
  assign list_clear = ftd_csr_apply_shared || ftd_sync_lane_flush || ftd_sync_restart_valid ||
      lane_end[1] || lane_decide[1] || !high_real;

  ftd_sync_list #(
      .LANES(LANES)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_sync_list_clear(list_clear),
      .ftd_sync_list_insert(lane_acq & lane_insert),
      .ftd_sync_list_confirm(lane_acq),
      .ftd_sync_list_fresh(lane_fresh),
      .ftd_sync_list_rel(lane_rel),
      .ftd_sync_list_corr(ftd_sync_lane_corr),
      .ftd_sync_list_mag(ftd_sync_lane_mag),
      .ftd_sync_list_offset(ftd_sync_lane_offset[CHAIN_W-1:0]),
      .ftd_sync_list_offset_low(ftd_sync_lane_offset_low[CHAIN_W-1:0]),
      .ftd_sync_list_sample_valid(lane_valid),
      .ftd_sync_list_slot(ftd_sync_lane_slot),
      .ftd_sync_list_frame_len(ftd_sync_frame_len),
      .ftd_sync_list_slot_valid(ftd_sync_slot_valid),
      .ftd_sync_list_conf_last(conf_less_one[FTD_INTERVAL_W-1:0]),
      .ftd_sync_list_best_valid(best_valid),
      .ftd_sync_list_best_rel(best_rel),
      .ftd_sync_list_done(list_done),
      .ftd_sync_list_done_rel(list_done_rel),
      .ftd_sync_list_best_move(list_best_move),
      .ftd_sync_list_best_lost(list_best_lost),
      .ftd_sync_list_done_lost(list_done_lost),
      .ftd_sync_list_sum_mag(list_sum_mag),
      .ftd_sync_list_sum_neg(list_sum_neg)
  );

  // Keep the strongest complete candidate
  // The record stays when its candidate is dropped or pushed out, marked as
  // lost, so that the attempt ends with no lock unless a stronger candidate
  // completes. The next strongest cannot take its place, since only the
  // record holds a marker position and time.
  always @(*) begin : b_best
    integer lane;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      final_value[lane] = lane_acq[lane] &&
          ((lane_last[lane] && lane_insert[lane]) || list_done[lane]);
      if (lane_last[lane] && lane_insert[lane]) begin
        value_mag[lane] = {{(FTD_ACC_MAG_W - FTD_MAG_W) {1'b0}}, lane_mag[lane]};
        value_neg[lane] = lane_corr[lane][FTD_CORR_VAL_W-1];
        value_rel[lane] = lane_rel[lane*FTD_REL_W+:FTD_REL_W];
      end else begin
        value_mag[lane] = list_sum_mag[lane*FTD_ACC_MAG_W+:FTD_ACC_MAG_W];
        value_neg[lane] = list_sum_neg[lane];
        value_rel[lane] = list_done_rel[lane*FTD_REL_W+:FTD_REL_W];
      end
      value_ge[lane]   = {1'b0, value_mag[lane]} >= ftd_csr_acq_thresh;
      value_lost[lane] = !(lane_last[lane] && lane_insert[lane]) && list_done_lost[lane];
    end

    // Chains complete out of offset order, so an equal value wins only with
    // the smaller original offset
    base_valid_low = best_valid && !lane_fresh[0];
    take_best_low = final_value[0] && (!base_valid_low || value_mag[0] > ftd_sync_best_mag ||
        (value_mag[0] == ftd_sync_best_mag && value_rel[0] < best_rel));
    after_low_valid = take_best_low || base_valid_low;
    after_low_ge = take_best_low ? value_ge[0] : best_ge;
    after_low_lost = take_best_low ? value_lost[0] :
        base_valid_low && (best_lost || list_best_lost[0]);

    base_valid_high = !lane_fresh[1] && after_low_valid;
    take_best_high = final_value[1] && (!base_valid_high || (take_best_low ?
        (value_mag[1] > value_mag[0] || (value_mag[1] == value_mag[0] && value_rel[1] < value_rel[0])) :
        (value_mag[1] > ftd_sync_best_mag ||
        (value_mag[1] == ftd_sync_best_mag && value_rel[1] < best_rel))));
    after_high_valid = take_best_high || base_valid_high;
    after_high_ge = take_best_high ? value_ge[1] : (lane_fresh[1] ? 1'b0 : after_low_ge);
    after_high_lost = take_best_high ? value_lost[1] : (!lane_fresh[1] &&
        (after_low_lost || (!take_best_low && base_valid_low && list_best_lost[1])));

    // Move the best record's marker on when its complete chain passes a
    // marker. A new best of the same attempt takes its place instead, while
    // one in a fresh high lane belongs to the next attempt.
    move_low = list_best_move[0] && base_valid_low && !take_best_low &&
        !(take_best_high && !lane_fresh[1]);
    move_high = list_best_move[1] && base_valid_high && !take_best_low && !take_best_high &&
        !lane_end[0];
    move_offset = move_high ? lane_offset[1] : lane_offset[0];

    lock_low = lane_end[0] && after_low_valid && after_low_ge && !after_low_lost;
    fail_low = lane_end[0] && !lock_low;
    lock_high = lane_end[1] && after_high_valid && after_high_ge && !after_high_lost;
    fail_high = lane_end[1] && !lock_high;
  end

  // Track the window peak, a later offset again needing a larger magnitude
  always @(*) begin
    take_peak_low = lane_window[0] && (lane_wrel[0] == {FTD_WREL_W{1'b0}} ||
        !peak_valid || lane_mag[0] > ftd_sync_peak_mag);
    peak_low_valid = take_peak_low || peak_valid;
    peak_low_ge = take_peak_low ? ftd_sync_lane_strong[0] : peak_ge;
    peak_low_rel = take_peak_low ? lane_wrel[0] : peak_rel;
    take_peak_high = lane_window[1] && (lane_wrel[1] == {FTD_WREL_W{1'b0}} ||
        (take_peak_low ? lane_mag[1] > lane_mag[0] : (!peak_valid ||
        lane_mag[1] > ftd_sync_peak_mag)));
    peak_high_valid = take_peak_high || peak_low_valid;
    peak_high_ge = take_peak_high ? ftd_sync_lane_strong[1] : peak_low_ge;
    peak_high_rel = take_peak_high ? lane_wrel[1] : peak_low_rel;

    located_low = peak_low_valid && peak_low_ge;
    located_high = peak_high_valid && peak_high_ge;
    loss_low = lane_decide[0] && !located_low && miss_at_limit;
    loss_high = lane_decide[1] && !located_high && miss_at_limit;

    // The high lane works for a new attempt only if the low lane left one
    high_real = !(lock_low || (lane_decide[0] && !loss_low));
  end

  // Decide a pending marker on the offsets seen so far when the stream ends
  // The token trails every lane of the stream, so the peak above holds the
  // window's offsets whose whole marker was received.
  assign cut = ftd_sync_lane_flush && ftd_sync_mode == MODE_TRACK;
  assign located_cut = window_seen && !window_stale[0] && peak_high_ge;

  // Follow the window of every new or moved best record of a live attempt
  // The frame stage drops the window it held and arms the one after the
  // record's marker, so the winner's window is followed at the lock and no
  // lock drops it.
  always @(*) begin
    best_change_low = take_best_low || move_low;
    best_change_high = (take_best_high || move_high) && high_real;
    follow_low = best_change_low && !fail_low && !fail_high;
    follow_high = best_change_high && !fail_high;
  end

  // Note the events that drop or replace the frame stage's window
  assign window_drop = ftd_csr_apply_shared || ftd_sync_lane_flush || ftd_sync_restart_valid ||
      follow_low || follow_high || lane_decide[0] || lane_decide[1] || fail_low || fail_high;

  // Note whether the current window has offered an offset yet
  assign window_now = |(lane_valid & lane_window);

  // Tell whether the best record's window has opened
  assign best_early = window_seen;

  // Resolve the mode and the records
  always @(*) begin
    if (ftd_csr_apply_shared) begin
      mode_next = MODE_WAIT;
    end else if (ftd_sync_lane_flush) begin
      mode_next = ftd_sync_mode == MODE_IDLE ? MODE_IDLE : MODE_WAIT;
    end else if (ftd_sync_restart_valid) begin
      mode_next = MODE_WAIT;
    end else if (lock_low || lock_high) begin
      mode_next = MODE_TRACK;
    end else if ((lane_decide[0] && !loss_low) || (lane_decide[1] && !loss_high)) begin
      mode_next = MODE_TRACK;
    end else begin
      mode_next = mode_walk;
    end

    if (ftd_csr_apply_shared || ftd_sync_lane_flush || ftd_sync_restart_valid) begin
      best_valid_next = 1'b0;
    end else if (lock_low) begin
      best_valid_next = 1'b1;
    end else if (lane_end[1] || lane_decide[1]) begin
      best_valid_next = lock_high;
    end else begin
      best_valid_next = after_high_valid;
    end

    peak_valid_next = !window_stale[0] && peak_high_valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_mode <= MODE_IDLE;
      acq_rel <= {FTD_REL_W{1'b0}};
      acq_interval <= {FTD_INTERVAL_W{1'b0}};
      miss_count <= {FTD_MISS_W{1'b0}};
      best_valid <= 1'b0;
      peak_valid <= 1'b0;
      window_seen <= 1'b0;
      window_stale <= 2'b00;
      ftd_sync_ev_lock <= 1'b0;
      ftd_sync_ev_decide <= 1'b0;
      ftd_sync_ev_located <= 1'b0;
      ftd_sync_ev_loss <= 1'b0;
      ftd_sync_ev_rel <= {FTD_WREL_W{1'b0}};
      ftd_sync_ev_early <= 1'b0;
      ftd_sync_ev_restart <= 1'b0;
      ftd_sync_ev_flush <= 1'b0;
    end else begin
      ftd_sync_mode <= mode_next;
      acq_rel <= rel_walk;
      acq_interval <= interval_walk;
      best_valid <= best_valid_next;
      peak_valid <= peak_valid_next;
      if (window_stale[0]) window_seen <= 1'b0;
      else if (window_now) window_seen <= 1'b1;
      window_stale <= {window_stale[0], window_drop};

      if (ftd_csr_apply_shared || ftd_sync_lane_flush || ftd_sync_restart_valid || lock_low ||
          lock_high) begin
        miss_count <= {FTD_MISS_W{1'b0}};
      end else if (lane_decide[0]) begin
        miss_count <= located_low ? {FTD_MISS_W{1'b0}} : miss_after[FTD_MISS_W-1:0];
      end else if (lane_decide[1]) begin
        miss_count <= located_high ? {FTD_MISS_W{1'b0}} : miss_after[FTD_MISS_W-1:0];
      end

      // Events for the frame stage, none in the cycle of an apply
      ftd_sync_ev_lock   <= !ftd_csr_apply_shared && (lock_low || lock_high);
      ftd_sync_ev_decide <= !ftd_csr_apply_shared && (lane_decide[0] || lane_decide[1] || cut);
      if (cut) begin
        ftd_sync_ev_located <= located_cut;
      end else begin
        ftd_sync_ev_located <= lane_decide[0] ? located_low : located_high;
      end
      ftd_sync_ev_loss <= !ftd_csr_apply_shared && (loss_low || loss_high);
      if (cut) begin
        ftd_sync_ev_rel <= located_cut ? peak_high_rel : WREL_CENTER;
      end else if (lane_decide[0]) begin
        ftd_sync_ev_rel <= located_low ? peak_low_rel : WREL_CENTER;
      end else begin
        ftd_sync_ev_rel <= located_high ? peak_high_rel : WREL_CENTER;
      end
      ftd_sync_ev_early <= !ftd_csr_apply_shared && !ftd_sync_lane_flush &&
          !ftd_sync_restart_valid && (follow_low || follow_high);
      ftd_sync_ev_restart <= !ftd_csr_apply_shared && (fail_low || fail_high || loss_low || loss_high);
      ftd_sync_ev_flush <= !ftd_csr_apply_shared && ftd_sync_lane_flush;
    end
  end

  // Sample the slot of the best record's frame, the slot bit of the newest
  // symbol of the offset SAMPLE_AHEAD past it. The sampler goes on after the
  // attempt, because a winner near the end of it is sampled after the lock.
  // The gap is taken from the stored best offset, so that no adder follows
  // the choice of a new best.
  assign sample_marker   = lane_offset[1] - SAMPLE_AHEAD;
  assign best_sample_gap = sample_marker - ftd_sync_best_offset;
  assign best_sample_hit = lane_valid[1] && best_sample_gap <= LANE_SPAN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_best_sampled <= 1'b0;
    end else if (take_best_low || (take_best_high && !lock_low) || move_low || move_high) begin
      ftd_sync_best_sampled <= 1'b0;
    end else if (best_sample_hit) begin
      ftd_sync_best_sampled <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!ftd_sync_best_sampled && best_sample_hit) ftd_sync_best_slot <= ftd_sync_lane_slot;
  end

  // Record data
  always @(posedge clk) begin : b_records
    integer lane;
    ftd_sync_ev_early_offset <= best_change_high ? lane_offset[1] : lane_offset[0];

    if (lock_low) begin
      best_ge   <= after_low_ge;
      best_lost <= after_low_lost;
    end else begin
      best_ge   <= after_high_ge;
      best_lost <= after_high_lost;
    end
    if (take_best_high && !lock_low) begin
      ftd_sync_best_offset <= lane_offset[1];
      ftd_sync_best_mag <= value_mag[1];
      ftd_sync_best_neg <= value_neg[1];
      ftd_sync_best_time <= ftd_sync_lane_time;
      ftd_sync_best_moved <= 1'b0;
      best_rel <= value_rel[1];
    end else if (take_best_low) begin
      ftd_sync_best_offset <= lane_offset[0];
      ftd_sync_best_mag <= value_mag[0];
      ftd_sync_best_neg <= value_neg[0];
      ftd_sync_best_time <= ftd_sync_lane_time;
      ftd_sync_best_moved <= 1'b0;
      best_rel <= value_rel[0];
    end else if (move_low || move_high) begin
      ftd_sync_best_offset <= move_offset;
      ftd_sync_best_time   <= ftd_sync_lane_time;
      ftd_sync_best_moved  <= 1'b1;
    end

    peak_ge  <= peak_high_ge;
    peak_rel <= peak_high_rel;
    if (take_peak_high) begin
      ftd_sync_peak_mag <= lane_mag[1];
      ftd_sync_peak_neg <= lane_corr[1][FTD_CORR_VAL_W-1];
      ftd_sync_peak_energy <= lane_energy[1];
      ftd_sync_peak_time <= ftd_sync_lane_time;
    end else if (take_peak_low) begin
      ftd_sync_peak_mag <= lane_mag[0];
      ftd_sync_peak_neg <= lane_corr[0][FTD_CORR_VAL_W-1];
      ftd_sync_peak_energy <= lane_energy[0];
      ftd_sync_peak_time <= ftd_sync_lane_time;
    end

    for (lane = 0; lane < 2; lane = lane + 1) begin
      if (lane_window[lane] && lane_wrel[lane] == WREL_CENTER) begin
        ftd_sync_center_time <= ftd_sync_lane_time;
      end
    end
  end

endmodule
