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
    .ev_lock(ftd_sync_ev_lock)
);
