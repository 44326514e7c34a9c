// Input buffer checkers

module ftd_siso_inbuf_sva #(
    parameter int READERS = 4,
    parameter int BANK_W = 3,
    parameter int BANKS = 6,
    parameter int OFFSET_W = 6,
    parameter int WRITE_INDEX_W = 14,
    parameter int READ_INDEX_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic tick,
    input logic half_begin,
    input logic write_en,
    input logic [BANK_W-1:0] write_bank,
    input logic [OFFSET_W-1:0] write_addr,
    input logic [WRITE_INDEX_W-1:0] write_index,
    input logic [READERS-1:0] read_en,
    input logic [READERS*BANK_W-1:0] read_bank,
    input logic [READERS*OFFSET_W-1:0] read_addr,
    input logic window_odd,
    input logic [READ_INDEX_W-1:0] fwd_index,
    input logic [WRITE_INDEX_W-1:0] bwd_index,
    input logic [READ_INDEX_W-1:0] near_index,
    input logic [READ_INDEX_W-1:0] far_index
);

  localparam int DEPTH = 1 << OFFSET_W;

  // Index that each entry holds in this half, or -1 before its write
  int stored[BANKS][DEPTH];

  // Index that each registered read request asks for, in reader order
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
      stored[write_bank][write_addr] <= int'(write_index);
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      requested[0] <= int'(fwd_index);
      requested[1] <= int'(bwd_index);
      requested[2] <= window_odd ? int'(near_index) : int'(far_index);
      requested[3] <= window_odd ? int'(far_index) : int'(near_index);
    end
  end

  // Entry j lives in bank floor(j / DEPTH) mod 6
  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick && write_en |-> int'(write_bank) == (int'(write_index) / DEPTH) % BANKS &&
      int'(write_addr) == int'(write_index) % DEPTH);

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    // Every read finds its own entry, written earlier in this half
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick && read_en[reader] |->
        stored[read_bank[reader*BANK_W+:BANK_W]][read_addr[reader*OFFSET_W+:OFFSET_W]] ==
        requested[reader]);
    a_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick && read_en[reader] |->
        int'(read_bank[reader*BANK_W+:BANK_W]) == (requested[reader] / DEPTH) % BANKS &&
        int'(read_addr[reader*OFFSET_W+:OFFSET_W]) == requested[reader] % DEPTH);

    // The four readers use four different banks
    for (genvar other = reader + 1; other < READERS; other++) begin : g_other
      a_bank_shared :
      assert property (@(posedge clk) disable iff (!rst_n)
          tick && read_en[reader] && read_en[other] |->
          read_bank[reader*BANK_W+:BANK_W] != read_bank[other*BANK_W+:BANK_W]);
    end
  end

endmodule
