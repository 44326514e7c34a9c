// Banked extrinsic access checker

module ftd_pi_xbank_sva (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_seq_half_start,
    ftd_eng_abandoned,
    ftd_eng_hold,
    ftd_pi_xw_done,
    ftd_bm_pair_k,
    ftd_bm_pair_single,
    ftd_bm_pair_last,
    issue,
    read_low,
    read_high,
    alloc_ptr,
    take,
    free_ptr,
    write_k,
    last_k,
    n_odd,
    return_valid,
    return_slot,
    read_pop,
    read_head,
    write_pop,
    write_head
);

  `include "ftd_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam int ENTRY_W = FTD_R4_SLOT_W - 1;
  localparam int READ_W = FTD_R4_XBANK_ADDR_W + FTD_R4_SLOT_W;
  localparam int WRITE_W = FTD_R4_XBANK_ADDR_W + FTD_EXT_W;

  input logic clk;
  input logic rst_n;
  input logic [FTD_N_W-1:0] ftd_csr_n;
  input logic ftd_seq_half_start;
  input logic ftd_eng_abandoned;
  input logic ftd_eng_hold;
  input logic ftd_pi_xw_done;
  input logic [FTD_N_W-1:0] ftd_bm_pair_k;
  input logic ftd_bm_pair_single;
  input logic ftd_bm_pair_last;
  input logic issue;
  input logic read_low;
  input logic read_high;
  input logic [ENTRY_W-1:0] alloc_ptr;
  input logic take;
  input logic [ENTRY_W-1:0] free_ptr;
  input logic [FTD_N_W-1:0] write_k;
  input logic [FTD_N_W-1:0] last_k;
  input logic n_odd;
  input logic [FTD_R4_XBANKS-1:0] return_valid;
  input logic [FTD_R4_XBANKS*FTD_R4_SLOT_W-1:0] return_slot;
  input logic [FTD_R4_XBANKS-1:0] read_pop;
  input logic [FTD_R4_XBANKS*READ_W-1:0] read_head;
  input logic [FTD_R4_XBANKS-1:0] write_pop;
  input logic [FTD_R4_XBANKS*WRITE_W-1:0] write_head;

  // Slot life: allocated, read expected, read returned
  logic [FTD_R4_SLOTS-1:0] allocated;
  logic [FTD_R4_SLOTS-1:0] expecting;
  logic [FTD_R4_SLOTS-1:0] returned;
  logic [FTD_R4_SLOTS-1:0] slot_error;

  // Extrinsic addresses touched in the half
  logic read_seen[FTD_N_MAX];
  logic write_seen[FTD_N_MAX];
  logic [FTD_N_W-1:0] read_address[FTD_R4_XBANKS];
  logic [FTD_N_W-1:0] write_address[FTD_R4_XBANKS];
  logic read_again;
  logic write_again;
  logic write_unread;
  int unsigned reads;
  int unsigned writes;
  logic abandoned_in_half;

  // Track every slot from allocation to release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated  <= '0;
      expecting  <= '0;
      returned   <= '0;
      slot_error <= '0;
    end else begin
      slot_error <= '0;
      for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
        if (return_valid[bank]) begin
          logic [FTD_R4_SLOT_W-1:0] slot;
          slot = return_slot[bank*FTD_R4_SLOT_W+:FTD_R4_SLOT_W];
          if (!allocated[slot] || !expecting[slot] || returned[slot]) slot_error[slot] <= 1'b1;
          returned[slot] <= 1'b1;
        end
      end
      if (issue) begin
        if (allocated[2*alloc_ptr] || allocated[2*alloc_ptr+1]) slot_error[2*alloc_ptr] <= 1'b1;
        allocated[2*alloc_ptr] <= 1'b1;
        allocated[2*alloc_ptr+1] <= 1'b1;
        expecting[2*alloc_ptr] <= read_low;
        expecting[2*alloc_ptr+1] <= read_high;
        returned[2*alloc_ptr] <= 1'b0;
        returned[2*alloc_ptr+1] <= 1'b0;
      end
      if (take) begin
        for (int half = 0; half < 2; half++) begin
          logic [FTD_R4_SLOT_W-1:0] slot;
          slot = {free_ptr, half[0]};
          if (!allocated[slot] || (expecting[slot] && !returned[slot])) slot_error[slot] <= 1'b1;
          allocated[slot] <= 1'b0;
        end
      end
    end
  end

  a_slots_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) slot_error == '0);

  // Record the addresses read and written since the half started
  always_comb begin
    for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
      read_address[bank] = {
        read_head[bank*READ_W+FTD_R4_SLOT_W+:FTD_R4_XBANK_ADDR_W], FTD_R4_XBANK_W'(bank)
      };
      write_address[bank] = {
        write_head[bank*WRITE_W+FTD_EXT_W+:FTD_R4_XBANK_ADDR_W], FTD_R4_XBANK_W'(bank)
      };
    end
  end

  always_comb begin
    read_again   = 1'b0;
    write_again  = 1'b0;
    write_unread = 1'b0;
    for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
      if (read_pop[bank] && read_seen[read_address[bank]]) read_again = 1'b1;
      if (write_pop[bank] && write_seen[write_address[bank]]) write_again = 1'b1;
      if (write_pop[bank] && !read_seen[write_address[bank]]) write_unread = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen <= '{default: 1'b0};
      write_seen <= '{default: 1'b0};
      reads <= 0;
      writes <= 0;
      abandoned_in_half <= 1'b0;
    end else if (ftd_seq_half_start) begin
      read_seen <= '{default: 1'b0};
      write_seen <= '{default: 1'b0};
      reads <= 0;
      writes <= 0;
      abandoned_in_half <= 1'b0;
    end else begin
      for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
        if (read_pop[bank]) read_seen[read_address[bank]] <= 1'b1;
        if (write_pop[bank]) write_seen[write_address[bank]] <= 1'b1;
      end
      reads  <= reads + $countones(read_pop);
      writes <= writes + $countones(write_pop);
      if (ftd_eng_abandoned) abandoned_in_half <= 1'b1;
    end
  end

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !read_again);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !write_again);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !write_unread);

  // A completed half has read and written every address exactly once
  a_half_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_pi_xw_done && !abandoned_in_half && !ftd_eng_abandoned |->
      reads == int'(ftd_csr_n) && writes == int'(ftd_csr_n));

  // Pairs from the step stream arrive in order
  a_pair_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ftd_bm_pair_k == write_k);

  a_pair_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ftd_bm_pair_single == (n_odd && (write_k == last_k)));

  a_pair_last :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ftd_bm_pair_last == (write_k == last_k));

  a_no_take_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_eng_hold |-> !take);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_hold);

  c_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_abandoned && take);

endmodule

bind ftd_pi_xbank ftd_pi_xbank_sva u_xbank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_n(ftd_csr_n),
    .ftd_seq_half_start(ftd_seq_half_start),
    .ftd_eng_abandoned(ftd_eng_abandoned),
    .ftd_eng_hold(ftd_eng_hold),
    .ftd_pi_xw_done(ftd_pi_xw_done),
    .ftd_bm_pair_k(ftd_bm_pair_k),
    .ftd_bm_pair_single(ftd_bm_pair_single),
    .ftd_bm_pair_last(ftd_bm_pair_last),
    .issue(issue),
    .read_low(read_low),
    .read_high(read_high),
    .alloc_ptr(alloc_ptr),
    .take(take),
    .free_ptr(free_ptr),
    .write_k(write_k),
    .last_k(last_k),
    .n_odd(n_odd),
    .return_valid(return_valid),
    .return_slot(return_slot),
    .read_pop(read_pop),
    .read_head(read_head),
    .write_pop(write_pop),
    .write_head(write_head)
);
