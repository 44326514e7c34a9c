// Acquisition chain checker

module ftd_sync_list_sva #(
    parameter int SLOTS   = 8,
    parameter int CHAIN_W = 18,
    parameter int COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [CHAIN_W-1:0] lane_offset,
    input logic lane_valid,
    input logic lane_slot,
    input logic [31:0] frame_len,
    input logic [1:0] slot_valid,
    input logic [COUNT_W-1:0] conf_last,
    input logic [SLOTS-1:0] entry_valid,
    input logic [SLOTS-1:0] entry_sampled,
    input logic [SLOTS-1:0] entry_armed,
    input logic [SLOTS-1:0] entry_slot,
    input logic [CHAIN_W-1:0] entry_marker[SLOTS],
    input logic [CHAIN_W-1:0] entry_next[SLOTS],
    input logic [COUNT_W-1:0] entry_count[SLOTS],
    input logic [SLOTS-1:0] move_low,
    input logic [SLOTS-1:0] move_high
);

  localparam logic [CHAIN_W-1:0] SAMPLE_AHEAD = 17;

  // Record the slot bit of both offsets of every lane cycle
  bit slot_at[1 << CHAIN_W];
  logic [1:0] slot_valid_seen;
  int unsigned moves;

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      slot_at[lane_offset] <= lane_slot;
      slot_at[lane_offset-CHAIN_W'(1)] <= lane_slot;
    end
    slot_valid_seen <= slot_valid;
  end

  function automatic logic [CHAIN_W-1:0] length_of(input bit slot);
    return slot ? CHAIN_W'(frame_len[31:16]) : CHAIN_W'(frame_len[15:0]);
  endfunction

  // Check every entry of the list
  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry
    // Next marker is one codeword of the sampled slot past the last one
    a_next_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_armed[entry] |->
        entry_next[entry] == entry_marker[entry] + length_of(
        entry_slot[entry]
    ));

    // The sampled slot is the stream's bit SAMPLE_AHEAD past the marker
    a_slot_from_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_sampled[entry] |->
        entry_slot[entry] == slot_at[entry_marker[entry]+SAMPLE_AHEAD]);

    // Only a sampled, valid slot places a next marker
    a_armed_valid_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_armed[entry] |->
        entry_sampled[entry] && slot_valid_seen[entry_slot[entry]]);

    // Confirmations stop at the confirmation count
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] |-> entry_count[entry] <= conf_last);
  end

  // Count chains that moved on past their last confirmation
  c_chain_moved :
  cover property (@(posedge clk) disable iff (!rst_n) |(move_low | move_high));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) moves <= 0;
    else if (|(move_low | move_high)) moves <= moves + 1;
  end

  final begin
    $display("ftd_sync_list_sva: %0d chain moves", moves);
  end

endmodule

bind ftd_sync_list ftd_sync_list_sva #(
    .SLOTS  (SLOTS),
    .CHAIN_W(CHAIN_W),
    .COUNT_W(CONF_DONE_W)
) u_sync_list_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lane_offset(lane_offset[1]),
    .lane_valid(ftd_sync_list_sample_valid),
    .lane_slot(ftd_sync_list_slot),
    .frame_len(ftd_sync_list_frame_len),
    .slot_valid(ftd_sync_list_slot_valid),
    .conf_last(ftd_sync_list_conf_last),
    .entry_valid(entry_valid),
    .entry_sampled(entry_sampled),
    .entry_armed(entry_armed),
    .entry_slot(entry_slot),
    .entry_marker(entry_marker),
    .entry_next(entry_next),
    .entry_count(entry_count),
    .move_low(move[0]),
    .move_high(move[1])
);
