// Permutation prefetch checker

module ftd_pi_sva #(
    parameter int RADIX = 2,
    parameter int SLOTS = 2
) (
    clk,
    rst_n,
    first_words,
    last_word,
    last_position,
    slot_select,
    code_slot,
    active,
    restart,
    flush,
    fetch_request,
    fetch_grant,
    fetch_word,
    return_any,
    push,
    pop,
    count,
    inflight,
    addr_valid,
    addr_ready,
    addr_data,
    addr_err
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam int STEPS = RADIX / 2;
  localparam int FIFO_WORDS = (RADIX == 4) ? FTD_R4_PI_FIFO_WORDS : FTD_PI_FIFO_WORDS;
  localparam int COUNT_W = $clog2(FIFO_WORDS + 1);
  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  input logic clk;
  input logic rst_n;
  input logic [SLOTS*FTD_PI_ADDR_W-1:0] first_words;
  input logic [FTD_PI_ADDR_W-1:0] last_word;
  input logic [FTD_PI_SLOT_W-1:0] last_position;
  input logic [SLOT_W-1:0] slot_select;
  input logic [SLOT_W-1:0] code_slot;
  input logic active;
  input logic restart;
  input logic flush;
  input logic fetch_request;
  input logic fetch_grant;
  input logic [FTD_PI_ADDR_W-1:0] fetch_word;
  input logic return_any;
  input logic push;
  input logic pop;
  input logic [COUNT_W-1:0] count;
  input logic [FTD_PI_INFLIGHT_W-1:0] inflight;
  input logic addr_valid;
  input logic addr_ready;
  input logic [STEPS*FTD_PI_ENTRY_W-1:0] addr_data;
  input logic [STEPS-1:0] addr_err;

  logic [FTD_N_W:0] taken;
  logic [FTD_N_W:0] stream_length;
  logic [FTD_PI_ADDR_W-1:0] first_word;
  logic [FTD_PI_ADDR_W-1:0] region_words;

  // Region of the stream's slot
  assign first_word = first_words[code_slot*FTD_PI_ADDR_W+:FTD_PI_ADDR_W];
  assign region_words = last_word - first_word;
  assign stream_length = {region_words, last_position} + 1'b1;

  // Entries handed out since the last restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (restart || flush) begin
      taken <= '0;
    end else if (addr_valid && addr_ready) begin
      taken <= taken + (FTD_N_W + 1)'(STEPS);
    end
  end

  // FIFO occupancy
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= FIFO_WORDS);

  a_room_for_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(inflight) <= FIFO_WORDS);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> 32'(count) < FIFO_WORDS);

  a_pop_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != 0);

  a_return_was_granted :
  assert property (@(posedge clk) disable iff (!rst_n) return_any |-> inflight != 0);

  // Fetches stay inside the region of the stream's slot
  a_fetch_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_request |-> (fetch_word >= first_word) && (fetch_word <= last_word));

  a_region_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> last_word >= first_word);

  // The engine keeps its slot while its stream runs
  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !restart && !flush |-> slot_select == code_slot);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_grant |-> fetch_request);

  // Stream handshake
  a_entry_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      addr_valid && !addr_ready && !restart && !flush |=> addr_valid && $stable(
      addr_data
  ) && $stable(
      addr_err
  ));

  a_no_entry_past_n :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid |-> taken < stream_length);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) restart || flush |=> !addr_valid);

  a_flagged_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid && (addr_err != '0) |-> addr_data == '0);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fetch_request, addr_valid}));

  a_entry_known :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid |-> !$isunknown(
      {addr_data, addr_err}
  ));

  // Both entries of a transfer carry the flag of their word
  a_flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n) addr_valid |-> (addr_err == '0) || (&addr_err));

  // Coverage
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(count) == FIFO_WORDS);

  c_restart_with_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) restart && inflight != 0);

  c_flagged_entry :
  cover property (@(posedge clk) disable iff (!rst_n) addr_valid && addr_ready && (addr_err != '0));

  c_restart_other_slot :
  cover property (@(posedge clk) disable iff (!rst_n) restart && active && (slot_select != code_slot));

endmodule

bind ftd_pi_stream ftd_pi_sva #(
    .RADIX(RADIX),
    .SLOTS(SLOTS)
) u_pi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .first_words(first_words),
    .last_word(last_word),
    .last_position(last_position),
    .slot_select(slot_select),
    .code_slot(code_slot),
    .active(active),
    .restart(restart),
    .flush(flush),
    .fetch_request(fetch_request),
    .fetch_grant(fetch_grant),
    .fetch_word(fetch_word),
    .return_any(return_any),
    .push(push),
    .pop(pop),
    .count(count),
    .inflight(inflight),
    .addr_valid(addr_valid),
    .addr_ready(addr_ready),
    .addr_data(addr_data),
    .addr_err(addr_err)
);
