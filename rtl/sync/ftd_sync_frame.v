// Frame descriptors and marker reports

module ftd_sync_frame #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_csr_apply_shared,
    ftd_csr_apply,
    ftd_csr_apply_slot,
    ftd_csr_accept,
    ftd_csr_marker_len,
    ftd_csr_cw_len,
    ftd_csr_frame_len,
    ftd_csr_slot_valid,
    ftd_in_snr,
    ftd_sync_received,
    ftd_sync_lane_valid_high,
    ftd_sync_lane_offset,
    ftd_sync_lane_slot,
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
    ftd_sync_center_time,
    ftd_sync_window_armed,
    ftd_sync_window_key,
    ftd_sync_desc_valid,
    ftd_sync_desc_start,
    ftd_sync_desc_seq,
    ftd_sync_desc_time,
    ftd_sync_desc_snr,
    ftd_sync_desc_slip,
    ftd_sync_desc_flags,
    ftd_sync_desc_slot,
    ftd_sync_next_seq,
    ftd_sync_refused,
    ftd_sync_restart_valid,
    ftd_sync_restart_offset,
    ftd_sync_report_valid,
    ftd_sync_report_pos,
    ftd_sync_report_mag,
    ftd_sync_report_energy,
    ftd_sync_polarity,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_sync_miss,
    ftd_sync_slip
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam integer WINDOW_STEP_W = FTD_CW_W + 1;
  localparam integer KEY_STEP_W = FTD_CW_W + 2;
  localparam integer KEY_BACK_VALUE = FTD_TRACK_HALF + LANES;
  localparam [WINDOW_STEP_W-1:0] WINDOW_BACK = FTD_TRACK_HALF[WINDOW_STEP_W-1:0];
  localparam [KEY_STEP_W-1:0] KEY_BACK = KEY_BACK_VALUE[KEY_STEP_W-1:0];
  localparam integer CODE_SLOTS = FTD_CODE_SLOTS;
  localparam integer HISTORY = 32;
  localparam integer HISTORY_INDEX_W = 5;
  localparam integer LANE_SHIFT = LANES > 1 ? 1 : 0;
  localparam [FTD_SYMIDX_W-1:0] HISTORY_SPAN = HISTORY * LANES;
  localparam [FTD_SYMIDX_W-1:0] SAMPLE_AHEAD = FTD_SLOT_SAMPLE_AHEAD;
  localparam [FTD_SYMIDX_W-1:0] RESTART_AHEAD = FTD_SLOT_RESTART_AHEAD;
  localparam integer LATE_MARGIN_VALUE = 3 * LANES;
  localparam [FTD_SYMIDX_W-1:0] LATE_MARGIN = LATE_MARGIN_VALUE;
  localparam integer APPLY_STAGES = 7;
  localparam integer APPLY_TAKE = 5;
  localparam integer AGE_BIT = FTD_SYMIDX_W - 3;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply_shared;
  input wire ftd_csr_apply;
  input wire ftd_csr_apply_slot;
  input wire [CODE_SLOTS-1:0] ftd_csr_accept;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_csr_frame_len;
  input wire [CODE_SLOTS-1:0] ftd_csr_slot_valid;
  input wire [FTD_SNR_W-1:0] ftd_in_snr;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_received;
  input wire ftd_sync_lane_valid_high;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_lane_offset;
  input wire ftd_sync_lane_slot;
  input wire ftd_sync_ev_lock;
  input wire ftd_sync_ev_decide;
  input wire ftd_sync_ev_located;
  input wire ftd_sync_ev_loss;
  input wire [FTD_WREL_W-1:0] ftd_sync_ev_rel;
  input wire ftd_sync_ev_early;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_ev_early_offset;
  input wire ftd_sync_ev_restart;
  input wire ftd_sync_ev_flush;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_best_offset;
  input wire [FTD_ACC_MAG_W-1:0] ftd_sync_best_mag;
  input wire ftd_sync_best_neg;
  input wire [FTD_TIME_W-1:0] ftd_sync_best_time;
  input wire ftd_sync_best_slot;
  input wire ftd_sync_best_sampled;
  input wire ftd_sync_best_moved;
  input wire [FTD_MAG_W-1:0] ftd_sync_peak_mag;
  input wire ftd_sync_peak_neg;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_peak_energy;
  input wire [FTD_TIME_W-1:0] ftd_sync_peak_time;
  input wire [FTD_TIME_W-1:0] ftd_sync_center_time;
  output reg ftd_sync_window_armed;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_window_key;
  output reg ftd_sync_desc_valid;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_desc_start;
  output reg [FTD_SEQ_W-1:0] ftd_sync_desc_seq;
  output reg [FTD_TIME_W-1:0] ftd_sync_desc_time;
  output reg [FTD_SNR_W-1:0] ftd_sync_desc_snr;
  output reg [FTD_SLIP_W-1:0] ftd_sync_desc_slip;
  output reg [FTD_FLAGS_W-1:0] ftd_sync_desc_flags;
  output reg ftd_sync_desc_slot;
  output reg [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  output reg ftd_sync_refused;
  output reg ftd_sync_restart_valid;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_restart_offset;
  output reg ftd_sync_report_valid;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  output reg [FTD_MAG_W-1:0] ftd_sync_report_mag;
  output reg [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
  output reg ftd_sync_polarity;
  output reg ftd_sync_lock;
  output reg ftd_sync_loss;
  output reg ftd_sync_miss;
  output reg ftd_sync_slip;

  // Window start and the leading marker
  reg [FTD_SYMIDX_W-1:0] window_start;
  reg [FTD_SYMIDX_W-1:0] lead_offset;
  reg [FTD_ACC_MAG_W-1:0] lead_strength;
  reg lead_neg;
  reg lead_predicted;
  reg [FTD_TIME_W-1:0] lead_time;
  reg first_after_acq;
  reg lead_slot;
  reg [FTD_CW_W-1:0] lead_cw_len;
  reg [FTD_CW_W-1:0] lead_frame_len;
  wire [CODE_SLOTS-1:0] applied_now;
  reg [APPLY_STAGES-1:0] apply_stage[0:CODE_SLOTS-1];
  reg [FTD_SYMIDX_W-1:0] apply_at[0:CODE_SLOTS-1];
  reg [CODE_SLOTS-1:0] apply_known;
  reg [CODE_SLOTS-1:0] apply_aged;
  reg age_mark;
  wire age_step;
  wire [CODE_SLOTS-1:0] apply_pending;
  wire [FTD_SYMIDX_W-1:0] lead_from_apply[0:CODE_SLOTS-1];
  reg [CODE_SLOTS-1:0] lead_before_apply;
  wire lead_applied;

  wire [FTD_SYMIDX_W-1:0] len;
  wire [FTD_SYMIDX_W-1:0] cw_len;
  wire [FTD_SYMIDX_W-1:0] frame_len;
  reg [WINDOW_STEP_W-1:0] window_offset[0:CODE_SLOTS-1];
  reg [KEY_STEP_W-1:0] key_offset[0:CODE_SLOTS-1];
  wire [FTD_SYMIDX_W-1:0] window_step;
  wire [FTD_SYMIDX_W-1:0] key_step;
  wire [FTD_SYMIDX_W-1:0] base;
  wire [FTD_SYMIDX_W-1:0] rel_step;
  wire [FTD_SYMIDX_W-1:0] marker_next;
  wire move_window;
  wire frame_close;
  wire frame_accepting;

  // Slot of the next frame
  reg slot_wait;
  reg slot_wait_best;
  reg slot_for_lead;
  reg [FTD_SYMIDX_W-1:0] slot_marker;
  reg [FTD_SYMIDX_W-1:0] slot_sample_at;
  reg [HISTORY-1:0] slot_history;
  reg [FTD_SYMIDX_W-1:0] history_offset;
  wire [FTD_SYMIDX_W-1:0] slot_gap;
  wire [FTD_SYMIDX_W-1:0] history_index;
  wire [FTD_SYMIDX_W-HISTORY_INDEX_W-1:0] unused_index_bits;
  wire slot_found;
  wire slot_hit;
  wire best_ready;
  wire slot_known;
  wire slot_now;
  wire slot_ok;
  wire slot_fail;
  wire slot_taken;
  wire lead_fail;
  wire arm_now;
  wire arm_late;
  wire [FTD_SYMIDX_W-1:0] window_next;
  wire [FTD_SYMIDX_W-1:0] window_lead;
  wire keep_window;
  wire lock_direct;
  wire arm_slot;
  wire [FTD_SYMIDX_W-1:0] arm_marker;
  reg [FTD_SYMIDX_W-1:0] lead_gap;
  wire received_whole;
  wire frame_take;

  // Trailing marker and frame
  wire [FTD_SYMIDX_W-1:0] trail_offset;
  wire [FTD_ACC_MAG_W-1:0] trail_strength;
  wire trail_neg;
  wire [FTD_TIME_W-1:0] trail_time;
  wire left;
  wire inverted;
  wire [FTD_SYMIDX_W-1:0] start;
  wire [FTD_SLIP_W-1:0] slip;
  wire [FTD_FLAGS_W-1:0] flags;

  // Lengths the frame's window was placed with
  assign len = {{(FTD_SYMIDX_W - FTD_MARKER_LEN_W) {1'b0}}, ftd_csr_marker_len};
  assign cw_len = {{(FTD_SYMIDX_W - FTD_CW_W) {1'b0}}, lead_cw_len};
  assign frame_len = {{(FTD_SYMIDX_W - FTD_CW_W) {1'b0}}, lead_frame_len};

  // Hold the window and key steps of each slot in two's complement. They
  // follow the profile every cycle, so they need no reset.
  always @(posedge clk) begin : b_steps
    integer slot;
    for (slot = 0; slot < CODE_SLOTS; slot = slot + 1) begin
      window_offset[slot] <= {1'b0, ftd_csr_frame_len[slot*FTD_CW_W+:FTD_CW_W]} - WINDOW_BACK;
      key_offset[slot] <= {2'b00, ftd_csr_frame_len[slot*FTD_CW_W+:FTD_CW_W]} +
          {{(KEY_STEP_W - FTD_MARKER_LEN_W) {1'b0}}, ftd_csr_marker_len} - KEY_BACK;
    end
  end

  // Keep the slot bits of the last lane cycles
  // A marker located late in its window is decided after the lanes have
  // passed its sample offset, so the sample is read back from this history.
  always @(posedge clk) begin
    if (ftd_sync_lane_valid_high) begin
      slot_history   <= {slot_history[HISTORY-2:0], ftd_sync_lane_slot};
      history_offset <= ftd_sync_lane_offset;
    end
  end

  // Find the slot of the frame after each new marker
  // A lock can come long after its winner was passed, so it takes the
  // decision unit's sample of the winner instead.
  assign slot_gap = history_offset - slot_sample_at;
  assign slot_found = slot_gap < HISTORY_SPAN;
  assign history_index = slot_gap >> LANE_SHIFT;
  assign unused_index_bits = history_index[FTD_SYMIDX_W-1:HISTORY_INDEX_W];
  assign slot_hit = slot_wait && slot_found;
  assign best_ready = slot_wait_best && ftd_sync_best_sampled;
  assign slot_known = slot_hit || best_ready;
  assign slot_now = best_ready ? ftd_sync_best_slot :
      slot_history[history_index[HISTORY_INDEX_W-1:0]];
  assign slot_ok = slot_known && ftd_csr_slot_valid[slot_now];
  assign slot_fail = slot_known && !ftd_csr_slot_valid[slot_now];

  // An early window already armed for the winner stays open through the lock
  // A winner taken in the lock's own cycle follows a window of its own.
  assign keep_window = ftd_sync_ev_lock && !ftd_sync_ev_early &&
      (slot_wait || ftd_sync_window_armed) && slot_marker == ftd_sync_best_offset;
  assign slot_taken = slot_known && (!move_window || keep_window) && !ftd_sync_ev_flush &&
      !ftd_sync_ev_restart;
  assign lead_fail = slot_taken && slot_fail && (slot_for_lead || keep_window);
  assign lock_direct = ftd_sync_ev_lock && !keep_window && ftd_sync_best_sampled &&
      ftd_csr_slot_valid[ftd_sync_best_slot];

  // Next window starts B - 16 after the marker it follows
  assign frame_close = ftd_sync_ev_decide && !ftd_sync_ev_loss;
  assign move_window = ftd_sync_ev_early || ftd_sync_ev_lock || frame_close;
  assign base = ftd_sync_ev_early ? ftd_sync_ev_early_offset :
      (ftd_sync_ev_lock ? ftd_sync_best_offset : window_start);
  assign rel_step = (ftd_sync_ev_early || ftd_sync_ev_lock) ? {FTD_SYMIDX_W{1'b0}} :
      {{(FTD_SYMIDX_W - FTD_WREL_W) {1'b0}}, ftd_sync_ev_rel};
  assign marker_next = base + rel_step;
  assign arm_slot = lock_direct ? ftd_sync_best_slot : slot_now;
  assign arm_marker = lock_direct ? ftd_sync_best_offset : slot_marker;
  // Never arm a window that the lanes have already reached
  // A window armed now first shows in the lanes three lane cycles after the
  // history's newest offset. Only an acquisition over slots of different B
  // can place one earlier, and a new attempt is then started, since the
  // window would never come.
  assign arm_now = lock_direct || (slot_taken && slot_ok);
  assign window_next = arm_marker + window_step;
  assign window_lead = window_next - history_offset;
  assign arm_late = arm_now && (window_lead[FTD_SYMIDX_W-1] || window_lead < LATE_MARGIN);

  assign window_step = {
    {(FTD_SYMIDX_W - WINDOW_STEP_W) {window_offset[arm_slot][WINDOW_STEP_W-1]}},
    window_offset[arm_slot]
  };
  assign key_step = {
    {(FTD_SYMIDX_W - KEY_STEP_W) {key_offset[arm_slot][KEY_STEP_W-1]}}, key_offset[arm_slot]
  };

  // Close the frame between the two markers
  assign trail_offset = window_start + {{(FTD_SYMIDX_W - FTD_WREL_W) {1'b0}}, ftd_sync_ev_rel};
  assign trail_strength = ftd_sync_ev_located ?
      {{(FTD_ACC_MAG_W - FTD_MAG_W) {1'b0}}, ftd_sync_peak_mag} : {FTD_ACC_MAG_W{1'b0}};
  assign trail_neg = ftd_sync_ev_located ? ftd_sync_peak_neg : ftd_sync_polarity;
  assign trail_time = ftd_sync_ev_located ? ftd_sync_peak_time : ftd_sync_center_time;
  assign left = lead_strength >= trail_strength;
  assign inverted = left ? lead_neg : trail_neg;
  assign start = left ? lead_offset + len : trail_offset - cw_len;
  assign slip = trail_offset[FTD_SLIP_W-1:0] - lead_offset[FTD_SLIP_W-1:0] -
      frame_len[FTD_SLIP_W-1:0];
  assign flags = {
    {(FTD_FLAGS_W - FTD_FLAG_FIRST_AFTER_ACQ - 1) {1'b0}},
    first_after_acq,
    !left,
    !ftd_sync_ev_located,
    lead_predicted,
    inverted
  };

  // Take a frame cut short by a flush only if its codeword was received
  // A right-justified frame ends before its located trailing marker, which
  // was received whole.
  always @(posedge clk) begin
    lead_gap <= ftd_sync_received - lead_offset;
  end

  assign received_whole = !left || lead_gap >= frame_len;
  assign frame_accepting = frame_close && (!ftd_sync_ev_flush || received_whole);
  assign frame_take = frame_accepting && ftd_csr_accept[lead_slot] && !lead_applied;

  // Mark frames led from before an apply of their slot alone
  // The first beat taken after the apply reaches the received count six
  // cycles later (ingress, boundary and three correlator stages), so the
  // apply's index is read then. Until its compare with the lead is
  // registered, every frame of the slot counts as applied, because a marker
  // decided by then was received before the apply. The register file holds
  // the slot's acceptance off in the cycle of the apply itself.
  assign applied_now = {{(CODE_SLOTS - 1) {1'b0}}, ftd_csr_apply} << ftd_csr_apply_slot;
  assign age_step = age_mark != ftd_sync_received[AGE_BIT];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < CODE_SLOTS; slot_index = slot_index + 1) begin : g_apply
      assign apply_pending[slot_index]   = |apply_stage[slot_index];
      assign lead_from_apply[slot_index] = lead_offset - apply_at[slot_index];
    end
  endgenerate

  assign lead_applied = apply_pending[lead_slot] || lead_before_apply[lead_slot];

  // Note the index of the apply of each slot
  // A noted apply is dropped two steps of the age bit later, well before
  // the compare with a new lead could wrap.
  always @(posedge clk or negedge rst_n) begin : b_apply
    integer slot;
    if (!rst_n) begin
      age_mark <= 1'b0;
      apply_known <= {CODE_SLOTS{1'b0}};
      apply_aged <= {CODE_SLOTS{1'b0}};
      lead_before_apply <= {CODE_SLOTS{1'b0}};
      for (slot = 0; slot < CODE_SLOTS; slot = slot + 1) begin
        apply_stage[slot] <= {APPLY_STAGES{1'b0}};
      end
    end else begin
      age_mark <= ftd_sync_received[AGE_BIT];
      for (slot = 0; slot < CODE_SLOTS; slot = slot + 1) begin
        if (ftd_csr_apply_shared) begin
          apply_stage[slot] <= {APPLY_STAGES{1'b0}};
          apply_known[slot] <= 1'b0;
          apply_aged[slot] <= 1'b0;
          lead_before_apply[slot] <= 1'b0;
        end else begin
          apply_stage[slot] <= {apply_stage[slot][APPLY_STAGES-2:0], applied_now[slot]};
          if (apply_stage[slot][APPLY_TAKE]) begin
            apply_known[slot] <= 1'b1;
            apply_aged[slot]  <= 1'b0;
          end else if (age_step) begin
            apply_known[slot] <= apply_known[slot] && !apply_aged[slot];
            apply_aged[slot]  <= 1'b1;
          end
          lead_before_apply[slot] <= apply_known[slot] && lead_from_apply[slot][FTD_SYMIDX_W-1];
        end
      end
    end
  end

  always @(posedge clk) begin : b_apply_at
    integer slot;
    for (slot = 0; slot < CODE_SLOTS; slot = slot + 1) begin
      if (apply_stage[slot][APPLY_TAKE]) apply_at[slot] <= ftd_sync_received;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_window_armed <= 1'b0;
      ftd_sync_polarity <= 1'b0;
      first_after_acq <= 1'b0;
      ftd_sync_next_seq <= {FTD_SEQ_W{1'b0}};
      ftd_sync_desc_valid <= 1'b0;
      ftd_sync_report_valid <= 1'b0;
      ftd_sync_lock <= 1'b0;
      ftd_sync_loss <= 1'b0;
      ftd_sync_miss <= 1'b0;
      ftd_sync_slip <= 1'b0;
      ftd_sync_refused <= 1'b0;
      ftd_sync_restart_valid <= 1'b0;
      slot_wait <= 1'b0;
      slot_wait_best <= 1'b0;
      lead_slot <= 1'b0;
      slot_for_lead <= 1'b0;
    end else if (ftd_csr_apply_shared) begin
      ftd_sync_window_armed <= 1'b0;
      ftd_sync_polarity <= 1'b0;
      first_after_acq <= 1'b0;
      ftd_sync_desc_valid <= 1'b0;
      ftd_sync_report_valid <= 1'b0;
      ftd_sync_lock <= 1'b0;
      ftd_sync_loss <= 1'b0;
      ftd_sync_miss <= 1'b0;
      ftd_sync_slip <= 1'b0;
      ftd_sync_refused <= 1'b0;
      ftd_sync_restart_valid <= 1'b0;
      slot_wait <= 1'b0;
      slot_wait_best <= 1'b0;
      lead_slot <= 1'b0;
      slot_for_lead <= 1'b0;
    end else begin
      // Arm the window once the slot of its frame is known
      // A failed attempt whose next one takes a best in the same cycle follows
      // that best's window.
      if (ftd_sync_ev_flush || (ftd_sync_ev_restart && !ftd_sync_ev_early)) begin
        ftd_sync_window_armed <= 1'b0;
        slot_wait <= 1'b0;
        slot_wait_best <= 1'b0;
      end else if (keep_window) begin
        ftd_sync_window_armed <= ftd_sync_window_armed || (slot_taken && slot_ok && !arm_late);
        slot_wait <= slot_wait && !slot_known;
      end else if (lock_direct) begin
        ftd_sync_window_armed <= !arm_late;
        slot_wait <= 1'b0;
        slot_wait_best <= 1'b0;
      end else if (ftd_sync_ev_lock) begin
        ftd_sync_window_armed <= 1'b0;
        slot_wait <= 1'b0;
        slot_wait_best <= 1'b1;
      end else if (move_window) begin
        ftd_sync_window_armed <= 1'b0;
        slot_wait <= 1'b1;
        slot_wait_best <= 1'b0;
      end else if (slot_taken) begin
        ftd_sync_window_armed <= slot_ok && !arm_late;
        slot_wait <= 1'b0;
        slot_wait_best <= 1'b0;
      end
      if (lock_direct) lead_slot <= ftd_sync_best_slot;
      else if (slot_taken) lead_slot <= slot_now;

      if (ftd_sync_ev_lock) ftd_sync_polarity <= ftd_sync_best_neg;
      else if (frame_close) ftd_sync_polarity <= trail_neg;

      if (ftd_sync_ev_lock) first_after_acq <= 1'b1;
      else if (ftd_sync_ev_decide || ftd_sync_ev_flush) first_after_acq <= 1'b0;

      // Issue the descriptor only while frames are accepted
      ftd_sync_desc_valid <= frame_take;
      if (frame_take) ftd_sync_next_seq <= ftd_sync_next_seq + 1'b1;

      ftd_sync_report_valid <= frame_close && ftd_sync_ev_located;
      ftd_sync_lock <= ftd_sync_ev_lock;
      ftd_sync_loss <= ftd_sync_ev_loss;
      ftd_sync_miss <= ftd_sync_ev_decide && !ftd_sync_ev_located;
      ftd_sync_slip <= frame_take && slip != {FTD_SLIP_W{1'b0}};

      // Refuse a frame whose slot is not accepting, or whose slot was applied
      // alone after its leading marker and before its trailing marker was
      // decided, and leave tracking when the next frame's slot is invalid
      ftd_sync_refused <= (frame_accepting && (!ftd_csr_accept[lead_slot] || lead_applied)) ||
          lead_fail;
      ftd_sync_restart_valid <= lead_fail || arm_late;

      // An early window's sample only serves the candidate, not yet a lead
      if (ftd_sync_ev_lock || frame_close) slot_for_lead <= 1'b1;
      else if (ftd_sync_ev_early) slot_for_lead <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (arm_now) begin
      lead_cw_len <= ftd_csr_cw_len[arm_slot*FTD_CW_W+:FTD_CW_W];
      lead_frame_len <= ftd_csr_frame_len[arm_slot*FTD_CW_W+:FTD_CW_W];
      window_start <= window_next;
      ftd_sync_window_key <= arm_marker + key_step;
    end
    if (move_window && !keep_window) begin
      slot_marker <= marker_next;
      slot_sample_at <= marker_next + SAMPLE_AHEAD;
    end
    if (lead_fail && slot_wait) begin
      ftd_sync_restart_offset <= slot_marker + RESTART_AHEAD;
    end else begin
      ftd_sync_restart_offset <= history_offset + RESTART_AHEAD;
    end

    if (ftd_sync_ev_lock) begin
      lead_offset <= ftd_sync_best_offset;
      lead_strength <= ftd_sync_best_moved ? {FTD_ACC_MAG_W{1'b0}} : ftd_sync_best_mag;
      lead_neg <= ftd_sync_best_neg;
      lead_predicted <= ftd_sync_best_moved;
      lead_time <= ftd_sync_best_time;
    end else if (frame_close) begin
      lead_offset <= trail_offset;
      lead_strength <= trail_strength;
      lead_neg <= trail_neg;
      lead_predicted <= !ftd_sync_ev_located;
      lead_time <= trail_time;
    end

    if (frame_close) begin
      ftd_sync_desc_start <= start;
      ftd_sync_desc_seq <= ftd_sync_next_seq;
      ftd_sync_desc_time <= lead_time;
      ftd_sync_desc_snr <= ftd_in_snr;
      ftd_sync_desc_slip <= slip;
      ftd_sync_desc_flags <= flags;
      ftd_sync_desc_slot <= lead_slot;
      ftd_sync_report_pos <= trail_offset;
      ftd_sync_report_mag <= ftd_sync_peak_mag;
      ftd_sync_report_energy <= ftd_sync_peak_energy;
    end
  end

endmodule
