// Front end checkers

module ftd_front_sva (
    input logic clk,
    input logic rst_n,
    input logic ftd_sync_desc_valid,
    input logic [31:0] ftd_sync_desc_seq,
    input logic [7:0] ftd_sync_desc_slip,
    input logic [7:0] ftd_sync_desc_flags,
    input logic ftd_sync_idle,
    input logic [31:0] ftd_sync_next_seq,
    input logic ev_lock,
    input logic ev_decide,
    input logic ev_loss,
    input logic ev_flush,
    input logic [1:0] mode,
    input logic lane_flush,
    input logic [1:0] lane_valid,
    input logic [7:0] entry_valid,
    input logic [14:0] entry_key[8],
    input logic [15:0] entry_rel[8],
    input logic winner_early,
    input logic low_end,
    input logic low_decide,
    input logic high_valid,
    input logic [31:0] lane_offset,
    input logic lane_slot,
    input logic ftd_sync_desc_slot,
    input logic ftd_sync_refused,
    input logic frame_close,
    input logic [31:0] lead_offset,
    input logic window_armed,
    input logic [31:0] window_start,
    input logic [31:0] slot_marker,
    input logic [31:0] frame_len
);

  localparam int HALF = 16;

  int unsigned early_locks;
  int unsigned late_locks;
  int unsigned low_lane_ends;
  int unsigned low_lane_decisions;

  logic [31:0] seq_expected;

  // Slot bit of every offset's sample symbol, by offset modulo 2^17
  localparam int SLOT_INDEX_W = 17;
  localparam logic [31:0] SAMPLE_AHEAD = HALF + 1;
  localparam logic [31:0] WINDOW_BACK = HALF;
  bit slot_at[1 << SLOT_INDEX_W];
  logic [31:0] close_lead;

  function automatic bit slot_of(input logic [31:0] marker);
    return slot_at[SLOT_INDEX_W'(marker+SAMPLE_AHEAD)];
  endfunction

  function automatic logic [31:0] length_of(input bit slot);
    return slot ? {16'd0, frame_len[31:16]} : {16'd0, frame_len[15:0]};
  endfunction

  // Record the lane slot of each offset in the cycle of its own lane
  // In a one-lane build lane_offset - 1 belongs to the previous cycle, whose
  // slot may differ, so the lower offset is written only with its lane.
  always_ff @(posedge clk) begin
    if (lane_valid[1]) begin
      slot_at[lane_offset[SLOT_INDEX_W-1:0]] <= lane_slot;
    end
    if (lane_valid[0]) begin
      slot_at[SLOT_INDEX_W'(lane_offset-32'd1)] <= lane_slot;
    end
    if (frame_close) close_lead <= lead_offset;
  end

  // A descriptor carries the slot sampled after its leading marker
  a_desc_slot_sampled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid |-> ftd_sync_desc_slot == slot_of(
      close_lead
  ));

  // A window opens B - 16 after its marker, with B of the sampled slot
  a_window_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      window_armed
  ) |-> window_start == slot_marker + length_of(
      slot_of(slot_marker)
  ) - WINDOW_BACK);

  a_refused_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !(ftd_sync_refused && ftd_sync_desc_valid));

  // Sequence numbers count issued descriptors from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_expected <= 32'd0;
    end else if (ftd_sync_desc_valid) begin
      seq_expected <= ftd_sync_desc_seq + 32'd1;
    end
  end

  a_seq_strictly_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid |-> ftd_sync_desc_seq == seq_expected);

  a_next_seq_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid |-> ftd_sync_next_seq == ftd_sync_desc_seq + 32'd1);

  a_slip_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid |-> 32'($signed(
      ftd_sync_desc_slip
  )) >= -HALF && 32'($signed(
      ftd_sync_desc_slip
  )) <= HALF);

  a_spare_flags_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid |-> ftd_sync_desc_flags[7:5] == 3'd0);

  a_busy_with_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid |-> !ftd_sync_idle);

  a_lock_and_frame_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_lock && ev_decide));

  // The end token trails every lane, and the stream ends without a loss or a lock
  a_flush_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) lane_flush |-> lane_valid == 2'b00);

  a_flush_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) ev_flush |-> !ev_loss && !ev_lock);

  a_flush_leaves_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) ev_flush |-> mode != 2'd3);

  // Candidates stay in the total order, valid ones first
  for (genvar slot = 0; slot < 7; slot++) begin : g_sorted
    a_list_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[slot+1] |-> entry_valid[slot] && (entry_key[slot] > entry_key[slot+1] ||
            (entry_key[slot] == entry_key[slot+1] && entry_rel[slot] < entry_rel[slot+1])));
  end

  // Count the decisions that take the less common paths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_locks <= 0;
      late_locks <= 0;
      low_lane_ends <= 0;
      low_lane_decisions <= 0;
    end else begin
      if (ev_lock && winner_early) early_locks <= early_locks + 1;
      if (ev_lock && !winner_early) late_locks <= late_locks + 1;
      if (low_end && high_valid) low_lane_ends <= low_lane_ends + 1;
      if (low_decide && high_valid) low_lane_decisions <= low_lane_decisions + 1;
    end
  end

  final begin
    $display("ftd_front_sva: locks %0d on an open window, %0d later; %0d attempts and %0d windows",
             early_locks, late_locks, low_lane_ends, low_lane_decisions);
    $display("ftd_front_sva: ended on the low lane with the high lane following");
  end

  c_list_full :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid == 8'hff);

  c_right_justified :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid && ftd_sync_desc_flags[3]);

  c_leading_predicted :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid && ftd_sync_desc_flags[1]);

  c_inverted :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid && ftd_sync_desc_flags[0]);

  c_trailing_predicted :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid && ftd_sync_desc_flags[2]);

  c_first_after_acquisition :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid && ftd_sync_desc_flags[4]);

  c_slip :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_desc_valid && ftd_sync_desc_slip != 8'd0);

endmodule

// The ingress checker shares this file with the synchronizer one because the
// two units are checked as a pair.
/* verilator lint_off DECLFILENAME */
module ftd_front_in_sva #(
    parameter int LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_csr_apply,
    input logic ftd_csr_gain_fixed,
    input logic [31:0] ftd_in_symbols,
    input logic flushing,
    input logic [7:0] flush_step,
    input logic drain_valid,
    input logic cap_valid,
    input logic cap_end,
    input logic flush_done,
    input logic [31:0] cap_index,
    input logic gain_done,
    input logic [31:0] gain_from,
    input logic [1:0] queue_count,
    input logic append,
    input logic append_room,
    input logic report_valid,
    input logic [2:0] gain_phase,
    input logic llr_valid,
    input logic [LANES*6-1:0] llr_data
);
  /* verilator lint_on DECLFILENAME */

  localparam int DEPTH = 112;
  localparam int QUEUE = 3;
  localparam int LOAD_STEP = 2;
  localparam int FLUSH_CYCLES = 31 + DEPTH / LANES;

  int signed   drain_slack;

  int signed   slack;
  int signed   slack_min;
  int unsigned arrivals;

  // Symbols by which the switch point still leads the quantizer
  assign slack = $signed(gain_from - ftd_in_symbols) + DEPTH;

  // A marker gain is queued before its first symbol is quantized
  a_gain_before_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_done && !ftd_csr_apply && !ftd_csr_gain_fixed |-> slack >= 0 && slack <= DEPTH);

  // A gain that arrives during a flush switches at a symbol the drain has
  // not quantized yet
  assign drain_slack = $signed(gain_from - cap_index) + DEPTH - (drain_valid ? LANES : 0);

  a_gain_ahead_of_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      flushing && int'(flush_step) > LOAD_STEP && gain_done && !ftd_csr_apply && !ftd_csr_gain_fixed
      |-> drain_slack >= 0);

  // A flush lasts a fixed number of cycles and takes no beat
  a_flush_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      flushing
  ) |-> flushing [* FLUSH_CYCLES] ##1 !flushing);

  a_flush_counts_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) flushing |=> $stable(ftd_in_symbols));

  a_drain_without_beat :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> flushing && !cap_valid);

  a_token_without_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cap_end |-> flushing && !cap_valid);

  a_done_without_llr :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> flushing && !llr_valid);

  a_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> append_room);

  a_queue_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE);

  // Reports come at least a tracking window apart, longer than a division
  a_report_finds_divider_idle :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> gain_phase == 3'd0);

  // LLRs stay inside the symmetric range
  for (genvar lane = 0; lane < LANES; lane++) begin : g_llr
    a_llr_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_valid |-> llr_data[lane*6+:6] != 6'b100000);
  end

  // Keep the smallest lead seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_min <= DEPTH;
      arrivals  <= 0;
    end else if (gain_done && !ftd_csr_apply && !ftd_csr_gain_fixed) begin
      arrivals <= arrivals + 1;
      if (slack < slack_min) slack_min <= slack;
    end
  end

  final begin
    if (arrivals != 0) begin
      $display("ftd_front_sva: %0d marker gains, smallest lead %0d of %0d symbols", arrivals,
               slack_min, DEPTH);
    end
  end

  c_gain_arrived :
  cover property (@(posedge clk) disable iff (!rst_n) gain_done && !ftd_csr_gain_fixed);

  c_two_switches_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == 2'd2);

  c_flush_done :
  cover property (@(posedge clk) disable iff (!rst_n) flush_done);

endmodule

bind ftd_sync ftd_front_sva u_front_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_sync_desc_valid(ftd_sync_desc_valid),
    .ftd_sync_desc_seq(ftd_sync_desc_seq),
    .ftd_sync_desc_slip(ftd_sync_desc_slip),
    .ftd_sync_desc_flags(ftd_sync_desc_flags),
    .ftd_sync_idle(ftd_sync_idle),
    .ftd_sync_next_seq(ftd_sync_next_seq),
    .ev_lock(ev_lock),
    .ev_decide(ev_decide),
    .ev_loss(ev_loss),
    .ev_flush(ev_flush),
    .mode(mode),
    .lane_flush(lane_flush),
    .lane_valid(lane_valid),
    .entry_valid(u_decide.u_list.entry_valid),
    .entry_key(u_decide.u_list.entry_key),
    .entry_rel(u_decide.u_list.entry_rel),
    .winner_early(u_decide.best_early),
    .low_end(u_decide.lane_end[0]),
    .low_decide(u_decide.lane_decide[0]),
    .high_valid(lane_valid[1]),
    .lane_offset(lane_offset),
    .lane_slot(lane_slot),
    .ftd_sync_desc_slot(ftd_sync_desc_slot),
    .ftd_sync_refused(ftd_sync_refused),
    .frame_close(u_frame.frame_close),
    .lead_offset(u_frame.lead_offset),
    .window_armed(window_armed),
    .window_start(u_frame.window_start),
    .slot_marker(u_frame.slot_marker),
    .frame_len(frame_len)
);

bind ftd_in ftd_front_in_sva #(
    .LANES(LANES)
) u_front_in_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_apply(ftd_csr_apply_shared),
    .ftd_csr_gain_fixed(ftd_csr_gain_fixed),
    .ftd_in_symbols(ftd_in_symbols),
    .flushing(ftd_in_flushing),
    .flush_step(flush_step),
    .drain_valid(drain_valid),
    .cap_valid(ftd_in_cap_valid),
    .cap_end(ftd_in_cap_end),
    .flush_done(ftd_in_flush_done),
    .cap_index(cap_index),
    .gain_done(gain_done),
    .gain_from(gain_from),
    .queue_count(queue_count),
    .append(append),
    .append_room(append_room),
    .report_valid(ftd_sync_report_valid),
    .gain_phase(u_gain.phase),
    .llr_valid(ftd_in_llr_valid),
    .llr_data(ftd_in_llr_data)
);

/* verilator lint_off DECLFILENAME */
module ftd_in_gain_sva (
    input logic clk,
    input logic rst_n,
    input logic ftd_csr_apply,
    input logic [7:0] ftd_csr_marker_len,
    input logic [2:0] ftd_csr_gain_avg,
    input logic ftd_sync_lock,
    input logic ftd_sync_loss,
    input logic [2:0] phase,
    input logic restart_s1,
    input logic [7:0] count,
    input logic [21:0] sum_mag,
    input logic [36:0] sum_spread
);
  /* verilator lint_on DECLFILENAME */

  localparam int MARKER_MAX = 192;

  longint unsigned length;
  longint unsigned mag_limit;
  longint unsigned spread_limit;

  // Bounds that hold the sums in their widths. The profile changes one cycle
  // before the apply clears the sums, so the apply cycle is left out.
  assign length = longint'(1) << ftd_csr_gain_avg;
  assign mag_limit = length * (128 * longint'(ftd_csr_marker_len) + 1);
  assign spread_limit = length * (16384 * longint'(ftd_csr_marker_len) *
                                  longint'(ftd_csr_marker_len) + 1);

  a_count_within_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ftd_csr_apply |-> longint'(count) <= length);

  a_empty_sums_are_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == 8'd0 |-> sum_mag == 22'd0 && sum_spread == 37'd0);

  a_mag_sum_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ftd_csr_apply && int'(ftd_csr_marker_len) <= MARKER_MAX |-> longint'(sum_mag) < mag_limit);

  a_spread_sum_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ftd_csr_apply && int'(ftd_csr_marker_len) <= MARKER_MAX |->
      longint'(sum_spread) < spread_limit);

  // Lock and loss are a tracking window away from any report
  a_restart_finds_divider_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_sync_lock || ftd_sync_loss |-> phase == 3'd0);

  c_sums_full :
  cover property (@(posedge clk) disable iff (!rst_n) count != 8'd0 && longint'(count) == length);

  c_restart_by_polarity :
  cover property (@(posedge clk) disable iff (!rst_n) phase == 3'd5 && restart_s1);

endmodule

bind ftd_in_gain ftd_in_gain_sva u_in_gain_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_apply(ftd_csr_apply_shared),
    .ftd_csr_marker_len(ftd_csr_marker_len),
    .ftd_csr_gain_avg(ftd_csr_gain_avg),
    .ftd_sync_lock(ftd_sync_lock),
    .ftd_sync_loss(ftd_sync_loss),
    .phase(phase),
    .restart_s1(restart_s1),
    .count(count),
    .sum_mag(sum_mag),
    .sum_spread(sum_spread)
);
