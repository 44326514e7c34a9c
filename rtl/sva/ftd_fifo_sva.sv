// FIFO checker

module ftd_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic push;
  logic pop;
  logic holding;
  logic first_word;
  logic [WIDTH-1:0] in_data_s1;
  logic [COUNT_WIDTH-1:0] next_count;
  logic watch_armed;
  logic [COUNT_WIDTH-1:0] ahead;
  logic [WIDTH-1:0] watched_data;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign holding = out_valid && !out_ready;
  assign first_word = push && (count == 0);
  assign next_count = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  // Delay the offered word
  always_ff @(posedge clk) begin
    in_data_s1 <= in_data;
  end

  // Watch one word at a time and count the words ahead of it
  // The formal proof picks the watched word freely; here the next word
  // pushed after the last watched word has left is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
      ahead <= '0;
    end else if (!watch_armed && push) begin
      watch_armed <= 1'b1;
      ahead <= count - COUNT_WIDTH'(pop);
      watched_data <= in_data;
    end else if (watch_armed && pop) begin
      if (ahead == '0) begin
        watch_armed <= 1'b0;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Check the count width
  if (COUNT_WIDTH < $clog2(DEPTH + 1)) begin : g_count_width
    $error("ftd_fifo: COUNT_WIDTH %0d cannot hold DEPTH %0d", COUNT_WIDTH, DEPTH);
  end

  // Occupancy
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == FULL_COUNT) |-> !in_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !out_valid);

  a_ready_is_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != FULL_COUNT));

  a_valid_is_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);

  a_count_follows_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(next_count));

  // Head
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) holding |=> out_valid && $stable(out_data));

  a_first_word_falls_through :
  assert property (@(posedge clk) disable iff (!rst_n) first_word |=> out_data == in_data_s1);

  // The watched word leaves unchanged, after the words ahead of it
  a_watched_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) watch_armed |-> ahead < count);

  a_watched_word_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_armed && pop && (ahead == '0) |-> out_data == watched_data);

  // Occupancy coverage
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == FULL_COUNT);

  c_empty_after_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) pop && count == 1);

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  c_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule
