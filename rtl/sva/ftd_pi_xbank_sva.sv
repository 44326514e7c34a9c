// Banked extrinsic access checker

module ftd_pi_xbank_sva (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_pi_addr_valid,
    ftd_pi_addr_ready,
    ftd_pi_addr_data,
    ftd_siso_in_valid,
    ftd_siso_in_ready,
    ftd_siso_in_apri,
    ftd_siso_in_addr,
    ftd_llr_xw_addr,
    ftd_llr_xw_data,
    ftd_llr_half_done,
    ftd_eng_abandoned,
    ftd_eng_hold,
    ftd_eng_starve,
    ftd_pi_xw_done,
    ftd_bm_pair_valid,
    ftd_bm_pair_k,
    ftd_bm_pair_single,
    ftd_bm_pair_last,
    issue,
    read_low,
    read_high,
    alloc_ptr,
    take,
    free_ptr,
    write_open,
    write_k,
    last_k,
    n_odd,
    return_valid,
    return_slot,
    read_pop,
    read_head,
    write_accept,
    write_pop,
    write_head,
    write_count
);

  `include "ftd_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam int ENTRY_W = FTD_R4_SLOT_W - 1;
  localparam int READ_W = FTD_R4_XBANK_ADDR_W + FTD_R4_SLOT_W;
  localparam int WRITE_W = FTD_R4_XBANK_ADDR_W + FTD_EXT_W;
  localparam int QUEUE_COUNT_W = 3;
  localparam int PAIRS_MAX = (FTD_N_MAX + 1) / 2;
  localparam int PAIR_W = $clog2(PAIRS_MAX);
  localparam int DONE_BOUND = 5;
  localparam int PROGRESS_BOUND = 10;
  localparam int LEAD_W = $clog2(FTD_R4_READ_LEAD + 1);

  input logic clk;
  input logic rst_n;
  input logic [FTD_N_W-1:0] ftd_csr_n;
  input logic ftd_seq_half_start;
  input logic ftd_seq_half_c2;
  input logic ftd_seq_half_first;
  input logic ftd_pi_addr_valid;
  input logic ftd_pi_addr_ready;
  input logic [FTD_R4_PAIR_ADDR_W-1:0] ftd_pi_addr_data;
  input logic ftd_siso_in_valid;
  input logic ftd_siso_in_ready;
  input logic [FTD_R4_PAIR_EXT_W-1:0] ftd_siso_in_apri;
  input logic [FTD_R4_PAIR_ADDR_W-1:0] ftd_siso_in_addr;
  input logic [FTD_R4_PAIR_ADDR_W-1:0] ftd_llr_xw_addr;
  input logic [FTD_R4_PAIR_EXT_W-1:0] ftd_llr_xw_data;
  input logic ftd_llr_half_done;
  input logic ftd_eng_abandoned;
  input logic ftd_eng_hold;
  input logic ftd_eng_starve;
  input logic ftd_pi_xw_done;
  input logic ftd_bm_pair_valid;
  input logic [FTD_N_W-1:0] ftd_bm_pair_k;
  input logic ftd_bm_pair_single;
  input logic ftd_bm_pair_last;
  input logic issue;
  input logic read_low;
  input logic read_high;
  input logic [ENTRY_W-1:0] alloc_ptr;
  input logic take;
  input logic [ENTRY_W-1:0] free_ptr;
  input logic write_open;
  input logic [FTD_N_W-1:0] write_k;
  input logic [FTD_N_W-1:0] last_k;
  input logic n_odd;
  input logic [FTD_R4_XBANKS-1:0] return_valid;
  input logic [FTD_R4_XBANKS*FTD_R4_SLOT_W-1:0] return_slot;
  input logic [FTD_R4_XBANKS-1:0] read_pop;
  input logic [FTD_R4_XBANKS*READ_W-1:0] read_head;
  input logic [FTD_R4_STEPS-1:0] write_accept;
  input logic [FTD_R4_XBANKS-1:0] write_pop;
  input logic [FTD_R4_XBANKS*WRITE_W-1:0] write_head;
  input logic [FTD_R4_XBANKS*QUEUE_COUNT_W-1:0] write_count;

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

  // Record the permutation entries taken in the half
  logic [FTD_N_W-1:0] transfers;
  logic [FTD_R4_PAIR_ADDR_W-1:0] transfer_data[PAIRS_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfers <= '0;
    end else if (ftd_seq_half_start) begin
      transfers <= '0;
    end else if (ftd_pi_addr_valid && ftd_pi_addr_ready) begin
      transfers <= transfers + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ftd_pi_addr_valid && ftd_pi_addr_ready && (int'(transfers) < PAIRS_MAX)) begin
      transfer_data[transfers[PAIR_W-1:0]] <= ftd_pi_addr_data;
    end
  end

  // Keep the value each address was last given by an accepted write
  logic [FTD_EXT_W-1:0] value_written[FTD_N_MAX];
  logic value_known[FTD_N_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_known <= '{default: 1'b0};
    end else begin
      for (int step = 0; step < FTD_R4_STEPS; step++) begin
        if (write_accept[step]) begin
          value_known[ftd_llr_xw_addr[step*FTD_N_W+:FTD_N_W]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int step = 0; step < FTD_R4_STEPS; step++) begin
      if (write_accept[step]) begin
        value_written[ftd_llr_xw_addr[step*FTD_N_W+:FTD_N_W]] <= ftd_llr_xw_data[step*FTD_EXT_W+:FTD_EXT_W];
      end
    end
  end

  // Compare each pair handed to the core with its steps
  // A pair past a flagged transfer carries its own step indices and a zero
  // a-priori. In the first constituent-2 half every a-priori is zero.
  logic take_in;
  logic [FTD_N_W-1:0] pair;
  logic pair_single;
  logic pair_dummy;
  logic address_wrong;
  logic apri_wrong;
  logic dummy_unflagged;

  assign take_in = ftd_siso_in_valid && ftd_siso_in_ready;
  assign pair = write_k >> 1;
  assign pair_single = n_odd && (write_k == last_k);
  assign pair_dummy = ftd_seq_half_c2 && (pair >= transfers);

  always_comb begin
    address_wrong = 1'b0;
    apri_wrong = 1'b0;
    dummy_unflagged = take_in && pair_dummy && !ftd_eng_abandoned;
    for (int step = 0; step < FTD_R4_STEPS; step++) begin
      logic [  FTD_N_W-1:0] address;
      logic [  FTD_N_W-1:0] expected;
      logic [FTD_EXT_W-1:0] apri;
      address = ftd_siso_in_addr[step*FTD_N_W+:FTD_N_W];
      apri = ftd_siso_in_apri[step*FTD_EXT_W+:FTD_EXT_W];
      if (ftd_seq_half_c2 && !pair_dummy && (int'(pair) < PAIRS_MAX)) begin
        expected = transfer_data[pair[PAIR_W-1:0]][step*FTD_N_W+:FTD_N_W];
      end else begin
        expected = write_k + FTD_N_W'(step);
      end
      if (take_in && !(step == 1 && pair_single)) begin
        if (address != expected) address_wrong = 1'b1;
        if (pair_dummy || (ftd_seq_half_c2 && ftd_seq_half_first)) begin
          if (apri != '0) apri_wrong = 1'b1;
        end else if ((int'(address) < FTD_N_MAX) && value_known[address]) begin
          if (apri != value_written[address]) apri_wrong = 1'b1;
        end
      end
    end
  end

  a_pair_address :
  assert property (@(posedge clk) disable iff (!rst_n) !address_wrong);

  a_pair_apri :
  assert property (@(posedge clk) disable iff (!rst_n) !apri_wrong);

  a_pair_past_flag :
  assert property (@(posedge clk) disable iff (!rst_n) !dummy_unflagged);

  // The half ends only after ftd_llr is done and every accepted write landed
  logic done_seen;
  int unsigned pending;
  int unsigned done_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
      pending   <= 0;
      done_wait <= 0;
    end else begin
      pending <= pending + $countones(write_accept) - $countones(write_pop);
      if (ftd_seq_half_start || ftd_pi_xw_done) begin
        done_seen <= 1'b0;
        done_wait <= 0;
      end else if (ftd_llr_half_done) begin
        done_seen <= 1'b1;
        done_wait <= 1;
      end else if (done_seen) begin
        done_wait <= done_wait + 1;
      end
    end
  end

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_pi_xw_done |-> done_seen && pending == 0 && write_count == '0);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_seen && !ftd_pi_xw_done |-> done_wait < DONE_BOUND);

  // A pair is taken within a bound while the core and both streams move
  logic moving;
  int unsigned pair_wait;

  assign moving = write_open && !ftd_seq_half_start && ftd_siso_in_ready && ftd_bm_pair_valid &&
      (!(ftd_seq_half_c2 && !ftd_eng_abandoned && ((transfers << 1) <= last_k)) || ftd_pi_addr_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_wait <= 0;
    end else if (!moving || take) begin
      pair_wait <= 0;
    end else begin
      pair_wait <= pair_wait + 1;
    end
  end

  a_pair_progress :
  assert property (@(posedge clk) disable iff (!rst_n) moving |-> pair_wait < PROGRESS_BOUND);

  // Follow the half from its start to ftd_pi_xw_done
  logic half_running;
  logic [FTD_N_W-1:0] half_n;
  logic [FTD_N_W-1:0] half_pairs;
  logic [FTD_N_W-1:0] pairs_in;
  logic [LEAD_W-1:0] lead_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_running <= 1'b0;
      half_n <= '0;
      pairs_in <= '0;
      lead_age <= '0;
    end else if (ftd_seq_half_start) begin
      half_running <= 1'b1;
      half_n <= ftd_csr_n;
      pairs_in <= '0;
      lead_age <= '0;
    end else begin
      if (ftd_pi_xw_done) half_running <= 1'b0;
      if (take) pairs_in <= pairs_in + 1'b1;
      if ((lead_age != '0 || issue) && (int'(lead_age) < FTD_R4_READ_LEAD)) begin
        lead_age <= lead_age + 1'b1;
      end
    end
  end

  assign half_pairs = (half_n + 1'b1) >> 1;

  // Check every bank access against the running half and its N
  logic read_outside;
  logic write_outside;
  logic read_beyond;
  logic write_beyond;

  always_comb begin
    read_outside  = 1'b0;
    write_outside = 1'b0;
    read_beyond   = 1'b0;
    write_beyond  = 1'b0;
    for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
      if (read_pop[bank] && !half_running) read_outside = 1'b1;
      if (write_pop[bank] && !half_running) write_outside = 1'b1;
      if (read_pop[bank] && (read_address[bank] >= half_n)) read_beyond = 1'b1;
      if (write_pop[bank] && (write_address[bank] >= half_n)) write_beyond = 1'b1;
    end
  end

  a_read_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) !read_outside);

  a_write_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) !write_outside);

  a_read_below_n :
  assert property (@(posedge clk) disable iff (!rst_n) !read_beyond);

  a_write_below_n :
  assert property (@(posedge clk) disable iff (!rst_n) !write_beyond);

  // Offer the oldest pair as soon as both its slots are filled
  // A cycle in which the core waits for a pair outside a hold and the read
  // lead must be a starve cycle, so a complete pair is never held back.
  logic [FTD_R4_SLOT_W-1:0] head_low;
  logic [FTD_R4_SLOT_W-1:0] head_high;
  logic head_ready;
  logic lead_passed;
  logic pair_due;
  logic starve_expected;

  assign head_low = {free_ptr, 1'b0};
  assign head_high = {free_ptr, 1'b1};
  assign head_ready = allocated[head_low] && allocated[head_high] &&
      (!expecting[head_low] || returned[head_low]) && (!expecting[head_high] || returned[head_high]);
  assign lead_passed = !ftd_seq_half_c2 || (int'(lead_age) == FTD_R4_READ_LEAD);
  assign pair_due = half_running && !ftd_seq_half_start && (pairs_in < half_pairs) && lead_passed &&
      ftd_siso_in_ready && !ftd_eng_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_expected <= 1'b0;
    end else begin
      starve_expected <= pair_due && !head_ready;
    end
  end

  a_pair_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_due && head_ready && ftd_bm_pair_valid |-> ftd_siso_in_valid);

  a_starve_count :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_eng_starve == starve_expected);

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
    .ftd_seq_half_c2(ftd_seq_half_c2),
    .ftd_seq_half_first(ftd_seq_half_first),
    .ftd_pi_addr_valid(ftd_pi_addr_valid),
    .ftd_pi_addr_ready(ftd_pi_addr_ready),
    .ftd_pi_addr_data(ftd_pi_addr_data),
    .ftd_siso_in_valid(ftd_siso_in_valid),
    .ftd_siso_in_ready(ftd_siso_in_ready),
    .ftd_siso_in_apri(ftd_siso_in_apri),
    .ftd_siso_in_addr(ftd_siso_in_addr),
    .ftd_llr_xw_addr(ftd_llr_xw_addr),
    .ftd_llr_xw_data(ftd_llr_xw_data),
    .ftd_llr_half_done(ftd_llr_half_done),
    .ftd_eng_abandoned(ftd_eng_abandoned),
    .ftd_eng_hold(ftd_eng_hold),
    .ftd_eng_starve(ftd_eng_starve),
    .ftd_pi_xw_done(ftd_pi_xw_done),
    .ftd_bm_pair_valid(ftd_bm_pair_valid),
    .ftd_bm_pair_k(ftd_bm_pair_k),
    .ftd_bm_pair_single(ftd_bm_pair_single),
    .ftd_bm_pair_last(ftd_bm_pair_last),
    .issue(issue),
    .read_low(read_low),
    .read_high(read_high),
    .alloc_ptr(alloc_ptr),
    .take(take),
    .free_ptr(free_ptr),
    .write_open(write_open),
    .write_k(write_k),
    .last_k(last_k),
    .n_odd(n_odd),
    .return_valid(return_valid),
    .return_slot(return_slot),
    .read_pop(read_pop),
    .read_head(read_head),
    .write_accept(write_accept),
    .write_pop(write_pop),
    .write_head(write_head),
    .write_count(write_count)
);
