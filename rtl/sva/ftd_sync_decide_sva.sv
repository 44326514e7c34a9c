// Acquisition winner checker

module ftd_sync_decide_sva #(
    parameter int SLOTS = 8,
    parameter int REL_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] mode,
    input logic [SLOTS-1:0] entry_valid,
    input logic [SLOTS-1:0] entry_dropped,
    input logic [REL_W-1:0] entry_rel[SLOTS],
    input logic best_valid,
    input logic [REL_W-1:0] best_rel,
    input logic best_lost,
    input logic [1:0] list_best_lost,
    input logic list_clear,
    input logic [1:0] lane_fresh,
    input logic [1:0] lane_valid,
    input logic [REL_W-1:0] acq_rel,
    input logic [REL_W-1:0] last_rel,
    input logic ev_lock
);

  localparam logic [1:0] MODE_ACQ = 2'd2;

  logic [REL_W-1:0] best_rel_before;
  bit best_kept;
  bit before_kept;
  bit loss_before;

  // Find a candidate among the kept, undropped entries
  function automatic bit kept_in_list(input logic [REL_W-1:0] rel);
    bit found = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (entry_valid[slot] && !entry_dropped[slot] && entry_rel[slot] == rel) found = 1'b1;
    end
    return found;
  endfunction

  always_ff @(posedge clk) begin
    best_rel_before <= best_rel;
    loss_before <= |list_best_lost;
  end

  // Look up the candidate the record holds and the one it held a cycle ago
  always_comb begin
    best_kept   = kept_in_list(best_rel);
    before_kept = kept_in_list(best_rel_before);
  end

  // Hold the best record's candidate in the list until it is marked lost
  a_best_kept_unless_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == MODE_ACQ && best_valid && !best_lost |-> best_kept);

  // Report a loss exactly when the record's candidate leaves or is dropped
  // The list also empties when a lane starts a new attempt.
  a_best_loss_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      best_valid && best_kept && !list_clear && lane_fresh == 2'b00 |=> before_kept != loss_before);

  // Never lock on a lost candidate
  a_lock_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lock |-> !best_lost);

  c_best_lost :
  cover property (@(posedge clk) disable iff (!rst_n) mode == MODE_ACQ && best_valid && best_lost);

  // End a search interval at the first lane past its last offset
  // The position passes the last offset only when an apply of one slot alone
  // lowers B_max below the offsets that the interval has covered.
  a_interval_ends_past_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == MODE_ACQ && acq_rel > last_rel && lane_valid != 2'b00
      |=> !(mode == MODE_ACQ && acq_rel > last_rel));

  c_interval_past_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      mode == MODE_ACQ && acq_rel > last_rel && lane_valid != 2'b00);

endmodule

bind ftd_sync_decide ftd_sync_decide_sva #(
    .SLOTS(FTD_CANDIDATES),
    .REL_W(FTD_REL_W)
) u_sync_decide_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mode(ftd_sync_mode),
    .entry_valid(u_list.entry_valid),
    .entry_dropped(u_list.entry_dropped),
    .entry_rel(u_list.entry_rel),
    .best_valid(best_valid),
    .best_rel(best_rel),
    .best_lost(best_lost),
    .list_best_lost(list_best_lost),
    .list_clear(list_clear),
    .lane_fresh(lane_fresh),
    .lane_valid(lane_valid),
    .acq_rel(acq_rel),
    .last_rel(last_rel),
    .ev_lock(ftd_sync_ev_lock)
);

// The window checker shares this file because it watches the decision unit's
// lanes against the frame stage's window.
/* verilator lint_off DECLFILENAME */
module ftd_sync_window_sva (
    input logic clk,
    input logic rst_n,
    input logic apply_shared,
    input logic [1:0] lane_used,
    input logic [31:0] lane_offset,
    input logic [5:0] lane_wrel_low,
    input logic [5:0] lane_wrel_high,
    input logic ev_lock,
    input logic ev_early,
    input logic [31:0] best_offset,
    input logic window_armed,
    input logic [31:0] window_start,
    input logic [31:0] slot_marker
);
  /* verilator lint_on DECLFILENAME */

  logic [31:0] start_used;
  logic used;
  logic apply_after;

  // Take the window start of each lane that the decision unit used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= 1'b0;
      apply_after <= 1'b0;
    end else begin
      used <= |lane_used;
      apply_after <= apply_shared;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_used[1]) start_used <= lane_offset - 32'(lane_wrel_high);
    else start_used <= lane_offset - 32'd1 - 32'(lane_wrel_low);
  end

  // Use a lane only while its window is still armed once every decision
  // taken before it has reached the frame stage
  a_window_lane_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      used && !apply_after && !apply_shared |-> window_armed && window_start == start_used);

  // Keep the winner's followed window through a lock, the only lock that
  // changes no window
  a_lock_keeps_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_lock && !ev_early && window_armed |-> slot_marker == best_offset);

  c_lock_on_open_window :
  cover property (@(posedge clk) disable iff (!rst_n) ev_lock && !ev_early && window_armed);

endmodule

bind ftd_sync ftd_sync_window_sva u_sync_window_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apply_shared(ftd_csr_apply_shared),
    .lane_used(u_decide.lane_valid & u_decide.lane_window),
    .lane_offset(lane_offset),
    .lane_wrel_low(lane_wrel[5:0]),
    .lane_wrel_high(lane_wrel[11:6]),
    .ev_lock(ev_lock),
    .ev_early(ev_early),
    .best_offset(best_offset),
    .window_armed(window_armed),
    .window_start(u_frame.window_start),
    .slot_marker(u_frame.slot_marker)
);
