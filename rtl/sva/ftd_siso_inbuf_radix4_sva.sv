// Radix-4 input buffer checkers

module ftd_siso_inbuf_radix4_sva #(
    parameter int READERS = 4,
    parameter int BANK_W = 3,
    parameter int BANKS = 6,
    parameter int PAIR_W = 5,
    parameter int WRITE_PAIR_W = 13,
    parameter int READ_PAIR_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic tick,
    input logic half_begin,
    input logic write_en,
    input logic [BANK_W-1:0] write_bank,
    input logic [PAIR_W-1:0] write_addr,
    input logic [WRITE_PAIR_W-1:0] write_pair,
    input logic [READERS-1:0] read_en,
    input logic [READERS*BANK_W-1:0] read_bank,
    input logic [READERS*PAIR_W-1:0] read_addr,
    input logic window_odd,
    input logic [READ_PAIR_W-1:0] fwd_pair,
    input logic [WRITE_PAIR_W-1:0] bwd_pair,
    input logic [READ_PAIR_W-1:0] near_pair,
    input logic [READ_PAIR_W-1:0] far_pair
);

  localparam int DEPTH = 1 << PAIR_W;

  // Pair that each entry holds in this half, or -1 before its write
  int stored[BANKS][DEPTH];

  // Pair that each registered read request asks for, in reader order
  int requested[READERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int entry = 0; entry < DEPTH; entry++) stored[bank][entry] <= -1;
      end
    end else if (half_begin) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int entry = 0; entry < DEPTH; entry++) stored[bank][entry] <= -1;
      end
    end else if (tick && write_en) begin
      stored[write_bank][write_addr] <= int'(write_pair);
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      requested[0] <= int'(fwd_pair);
      requested[1] <= int'(bwd_pair);
      requested[2] <= window_odd ? int'(near_pair) : int'(far_pair);
      requested[3] <= window_odd ? int'(far_pair) : int'(near_pair);
    end
  end

  // Pair j lives in bank floor(j / 32) mod 6
  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick && write_en |-> int'(write_bank) == (int'(write_pair) / DEPTH) % BANKS &&
      int'(write_addr) == int'(write_pair) % DEPTH);

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    // Every read finds its own pair, written earlier in this half
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick && read_en[reader] |->
        stored[read_bank[reader*BANK_W+:BANK_W]][read_addr[reader*PAIR_W+:PAIR_W]] ==
        requested[reader]);
    a_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick && read_en[reader] |->
        int'(read_bank[reader*BANK_W+:BANK_W]) == (requested[reader] / DEPTH) % BANKS &&
        int'(read_addr[reader*PAIR_W+:PAIR_W]) == requested[reader] % DEPTH);

    // The four readers use four different banks
    for (genvar other = reader + 1; other < READERS; other++) begin : g_other
      a_bank_shared :
      assert property (@(posedge clk) disable iff (!rst_n)
          tick && read_en[reader] && read_en[other] |->
          read_bank[reader*BANK_W+:BANK_W] != read_bank[other*BANK_W+:BANK_W]);
    end
  end

endmodule
