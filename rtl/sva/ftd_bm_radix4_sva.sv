// Radix-4 pair stream checkers

module ftd_bm_radix4_sva #(
    parameter int BUF_WORDS = 6,
    parameter int PAIR_W = 63
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_seq_half_start,
    input logic even_read,
    input logic odd_read,
    input logic [2:0] count,
    input logic [1:0] inflight,
    input logic ftd_bm_pair_valid,
    input logic ftd_bm_pair_ready,
    input logic [PAIR_W-1:0] pair,
    input logic pair_odd,
    input logic ftd_bm_pair_single,
    input logic ftd_bm_pair_last,
    input logic ftd_bm_read_done
);

  logic read_over;

  // Track the end of the reads of a half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_over <= 1'b0;
    end else if (ftd_seq_half_start) begin
      read_over <= 1'b0;
    end else if (ftd_bm_read_done) begin
      read_over <= 1'b1;
    end
  end

  // Pair held until taken
  a_pair_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_bm_pair_valid && !ftd_bm_pair_ready && !ftd_seq_half_start |=>
      ftd_bm_pair_valid && $stable(
      pair
  ));

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_bm_pair_valid |-> !pair_odd);

  a_single_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_bm_pair_valid && ftd_bm_pair_single |-> ftd_bm_pair_last);

  // Buffer words and those in flight fit the buffer
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + int'(inflight) <= BUF_WORDS);

  // No bank read once the last word has been read
  a_read_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_bm_read_done |=> !ftd_bm_read_done);

  a_no_read_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_over || ftd_bm_read_done |-> !even_read && !odd_read);

endmodule

bind ftd_bm_read_radix4 ftd_bm_radix4_sva #(
    .BUF_WORDS(BUF_WORDS),
    .PAIR_W(4 * FTD_R4_PAIR_LLR_W + FTD_R4_PAIR_TX_W + FTD_N_W + 2)
) u_radix4_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_seq_half_start(ftd_seq_half_start),
    .even_read(even_read),
    .odd_read(odd_read),
    .count(count),
    .inflight(inflight),
    .ftd_bm_pair_valid(ftd_bm_pair_valid),
    .ftd_bm_pair_ready(ftd_bm_pair_ready),
    .pair({
      ftd_bm_pair_rs,
      ftd_bm_pair_r1,
      ftd_bm_pair_r2,
      ftd_bm_pair_r3,
      ftd_bm_pair_tx,
      ftd_bm_pair_k,
      ftd_bm_pair_single,
      ftd_bm_pair_last
    }),
    .pair_odd(ftd_bm_pair_k[0]),
    .ftd_bm_pair_single(ftd_bm_pair_single),
    .ftd_bm_pair_last(ftd_bm_pair_last),
    .ftd_bm_read_done(ftd_bm_read_done)
);
