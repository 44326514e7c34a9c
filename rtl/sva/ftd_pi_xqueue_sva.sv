// Extrinsic bank queue checker

module ftd_pi_xqueue_sva #(
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic push_first,
    input logic push_second,
    input logic pop,
    input logic [COUNT_WIDTH-1:0] count
);

  // No queue overflows or pops empty
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) + int'(push_first) + int'(push_second) - int'(pop) <= DEPTH);

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH);

  c_two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) push_first && push_second);

endmodule

bind ftd_pi_xqueue ftd_pi_xqueue_sva #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_xqueue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push_first(push_first),
    .push_second(push_second),
    .pop(pop),
    .count(count)
);
