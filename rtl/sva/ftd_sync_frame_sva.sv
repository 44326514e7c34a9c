// Frame length and apply checker

module ftd_sync_frame_sva #(
    parameter int SLOTS = 2,
    parameter int INDEX_W = 32,
    parameter int LENGTH_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic apply_slot,
    input logic apply_shared,
    input logic [SLOTS-1:0] accept,
    input logic [INDEX_W-1:0] received,
    input logic ev_lock,
    input logic frame_close,
    input logic frame_take,
    input logic refused,
    input logic lead_applied,
    input logic [INDEX_W-1:0] lead_offset,
    input logic [INDEX_W-1:0] window_start,
    input logic [LENGTH_W-1:0] lead_frame_len,
    input logic desc_valid,
    input logic desc_slot
);

  localparam logic [INDEX_W-1:0] WINDOW_BACK = 16;
  localparam logic [INDEX_W-1:0] ORDER_FREE = 8;

  logic [SLOTS-1:0] applied_since_lead;
  logic [SLOTS-1:0] applied_at_close;
  logic [SLOTS-1:0] slot_applied;
  logic [SLOTS-1:0] apply_seen;
  logic [INDEX_W-1:0] apply_floor[SLOTS];
  logic [INDEX_W-1:0] closed_lead;
  logic [INDEX_W-1:0] lead_to_apply;

  assign slot_applied = apply && !apply_shared ? SLOTS'(1) << apply_slot : '0;

  // Track the applies of each slot since the last leading marker
  // An apply in the cycle of a new lead counts for the frame it leads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_since_lead <= '0;
      applied_at_close   <= '0;
    end else if (apply_shared) begin
      applied_since_lead <= '0;
      applied_at_close   <= '0;
    end else begin
      if (ev_lock || frame_close) applied_since_lead <= slot_applied;
      else applied_since_lead <= applied_since_lead | slot_applied;
      if (frame_close) applied_at_close <= applied_since_lead;
    end
  end

  // Track the last apply of each slot alone and the lead of each closed frame
  // The received count at the apply lags the ingress, so it is a lower bound
  // of the apply's first symbol.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apply_seen <= '0;
    else if (apply_shared) apply_seen <= '0;
    else apply_seen <= apply_seen | slot_applied;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_applied[slot]) apply_floor[slot] <= received;
    end
    if (frame_close) closed_lead <= lead_offset;
  end

  assign lead_to_apply = apply_floor[desc_slot] - closed_lead - ORDER_FREE;

  // Close an issued frame with the lengths its window was placed with
  a_take_with_window_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_take |-> window_start == lead_offset + INDEX_W'(lead_frame_len) - WINDOW_BACK);

  // Never issue a frame whose slot was applied while it was tracked
  a_applied_frame_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !applied_at_close[desc_slot]);

  // Never issue a frame led from before an apply of its slot, outside the
  // order-free band, once that apply has come before its trailing marker
  a_lead_before_apply_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && apply_seen[desc_slot] |-> lead_to_apply[INDEX_W-1] || lead_to_apply == '0);

  // Expect the slot to be held from accepting in the cycle of its own apply
  a_apply_not_accepting :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && !apply_shared |-> !accept[apply_slot]);

  c_applied_frame_refused :
  cover property (@(posedge clk) disable iff (!rst_n) frame_close && lead_applied ##1 refused);

endmodule

bind ftd_sync_frame ftd_sync_frame_sva #(
    .SLOTS(CODE_SLOTS),
    .INDEX_W(FTD_SYMIDX_W),
    .LENGTH_W(FTD_CW_W)
) u_sync_frame_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apply(ftd_csr_apply),
    .apply_slot(ftd_csr_apply_slot),
    .apply_shared(ftd_csr_apply_shared),
    .accept(ftd_csr_accept),
    .received(ftd_sync_received),
    .ev_lock(ftd_sync_ev_lock),
    .frame_close(frame_close),
    .frame_take(frame_take),
    .refused(ftd_sync_refused),
    .lead_applied(lead_applied),
    .lead_offset(lead_offset),
    .window_start(window_start),
    .lead_frame_len(lead_frame_len),
    .desc_valid(ftd_sync_desc_valid),
    .desc_slot(ftd_sync_desc_slot)
);
