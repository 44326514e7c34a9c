// Acquisition chain checker

module ftd_sync_list_sva #(
    parameter int SLOTS   = 8,
    parameter int CHAIN_W = 18,
    parameter int REL_W   = 16,
    parameter int COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [CHAIN_W-1:0] low_offset,
    input logic [CHAIN_W-1:0] high_offset,
    input logic [1:0] lane_valid,
    input logic lane_slot,
    input logic [31:0] frame_len,
    input logic [COUNT_W-1:0] conf_last,
    input logic insert_low,
    input logic insert_high,
    input logic [2*REL_W-1:0] lane_rel,
    input logic [SLOTS-1:0] entry_valid,
    input logic [SLOTS-1:0] entry_sampled,
    input logic [SLOTS-1:0] entry_armed,
    input logic [SLOTS-1:0] entry_dropped,
    input logic [SLOTS-1:0] entry_slot,
    input logic [REL_W-1:0] entry_rel[SLOTS],
    input logic [CHAIN_W-1:0] entry_next[SLOTS],
    input logic [COUNT_W-1:0] entry_count[SLOTS],
    input logic [SLOTS-1:0] match_low,
    input logic [SLOTS-1:0] match_high,
    input logic [SLOTS-1:0] move_low,
    input logic [SLOTS-1:0] move_high
);

  localparam logic [CHAIN_W-1:0] SAMPLE_AHEAD = 17;

  // Slot bit of every lane offset, and each candidate's last marker by its
  // original offset, which is unique within an attempt
  bit slot_at[1 << CHAIN_W];
  logic [CHAIN_W-1:0] marker_of[1 << REL_W];
  int unsigned moves;

  // Lengths of the last two cycles, and per candidate the two that were in
  // force when it placed its next marker. An apply of one slot alone leaves
  // a placed marker as it is.
  logic [31:0] frame_len_last;
  logic [31:0] frame_len_before;
  bit armed_of[1 << REL_W];
  logic [CHAIN_W-1:0] placed_newer[1 << REL_W];
  logic [CHAIN_W-1:0] placed_older[1 << REL_W];

  function automatic logic [CHAIN_W-1:0] length_of(input logic [31:0] lengths, input bit slot);
    return slot ? CHAIN_W'(lengths[31:16]) : CHAIN_W'(lengths[15:0]);
  endfunction

  // Record slots, insertions and every step of a chain
  // The low lane is recorded only when it is valid. In a one-lane build its
  // offset is the high offset of the cycle before, whose slot bit is older.
  always_ff @(posedge clk) begin
    if (lane_valid[1]) slot_at[high_offset] <= lane_slot;
    if (lane_valid[0]) slot_at[low_offset] <= lane_slot;
    if (insert_low) marker_of[lane_rel[REL_W-1:0]] <= low_offset;
    if (insert_high) marker_of[lane_rel[2*REL_W-1:REL_W]] <= high_offset;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (match_low[entry] || move_low[entry]) marker_of[entry_rel[entry]] <= low_offset;
      else if (match_high[entry] || move_high[entry]) marker_of[entry_rel[entry]] <= high_offset;
    end
  end

  // Record the lengths each candidate's next marker was placed with
  always_ff @(posedge clk) begin
    frame_len_last   <= frame_len;
    frame_len_before <= frame_len_last;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (entry_valid[entry]) armed_of[entry_rel[entry]] <= entry_armed[entry];
      if (entry_valid[entry] && entry_armed[entry] && !armed_of[entry_rel[entry]]) begin
        placed_newer[entry_rel[entry]] <= length_of(frame_len_last, entry_slot[entry]);
        placed_older[entry_rel[entry]] <= length_of(frame_len_before, entry_slot[entry]);
      end
    end
  end

  // Check every entry of the list
  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry
    logic [CHAIN_W-1:0] marker;
    logic placing;
    logic [CHAIN_W-1:0] newer;
    logic [CHAIN_W-1:0] older;
    assign marker = marker_of[entry_rel[entry]];
    assign placing = !armed_of[entry_rel[entry]];
    assign newer = placing ? length_of(
        frame_len_last, entry_slot[entry]
    ) : placed_newer[entry_rel[entry]];
    assign older = placing ? length_of(
        frame_len_before, entry_slot[entry]
    ) : placed_older[entry_rel[entry]];

    // Before its slot is known the entry waits for the sample offset
    a_waits_for_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && !entry_sampled[entry] |-> entry_next[entry] == marker + SAMPLE_AHEAD);

    // Next marker is one codeword of the sampled slot past the last one,
    // with the slot's length in force when the marker was placed
    a_next_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_armed[entry] |->
        entry_next[entry] == marker + newer || entry_next[entry] == marker + older);

    // The sampled slot is the stream's bit SAMPLE_AHEAD past the marker
    a_slot_from_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_sampled[entry] |->
        entry_slot[entry] == slot_at[marker+SAMPLE_AHEAD]);

    // A dropped candidate never confirms or moves again
    a_dropped_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_dropped[entry] |->
        !(match_low[entry] || match_high[entry] || move_low[entry] || move_high[entry]));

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
    .REL_W  (FTD_REL_W),
    .COUNT_W(CONF_DONE_W)
) u_sync_list_sva (
    .clk(clk),
    .rst_n(rst_n),
    .low_offset(lane_offset[0]),
    .high_offset(lane_offset[1]),
    .lane_valid(ftd_sync_list_sample_valid),
    .lane_slot(ftd_sync_list_slot),
    .frame_len(ftd_sync_list_frame_len),
    .conf_last(ftd_sync_list_conf_last),
    .insert_low(insert_low),
    .insert_high(insert_high),
    .lane_rel(ftd_sync_list_rel),
    .entry_valid(entry_valid),
    .entry_sampled(entry_sampled),
    .entry_armed(entry_armed),
    .entry_dropped(entry_dropped),
    .entry_slot(entry_slot),
    .entry_rel(entry_rel),
    .entry_next(entry_next),
    .entry_count(entry_count),
    .match_low(match[0]),
    .match_high(match[1]),
    .move_low(move[0]),
    .move_high(move[1])
);
