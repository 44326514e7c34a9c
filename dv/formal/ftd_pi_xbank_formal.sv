// Radix-4 extrinsic access proof

module ftd_pi_xbank_formal #(
    parameter int N_LOW = 12,
    parameter int N_HIGH = 20,
    parameter int DONE_BOUND = 5,
    parameter int PROGRESS_BOUND = 10,
    parameter bit PROGRESS_CHECK = 0
) (
    clk,
    rst_n,
    n,
    watched,
    watched_slot,
    half_start,
    half_c2,
    half_first,
    pi_valid,
    pi_data,
    pi_err,
    bm_valid,
    bm_rs,
    bm_r1,
    bm_r2,
    bm_r3,
    bm_tx,
    bm_k,
    bm_single,
    bm_last,
    core_ready,
    xw_valid,
    xw_addr,
    xw_data,
    half_done
);

  `include "ftd_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam int BANK_W = FTD_R4_XBANK_W;
  localparam int COUNT_W = 3;

  input logic clk;
  input logic rst_n;
  input logic [FTD_N_W-1:0] n;
  input logic [FTD_N_W-1:0] watched;
  input logic [FTD_N_W-1:0] watched_slot;
  input logic half_start;
  input logic half_c2;
  input logic half_first;
  input logic pi_valid;
  input logic [FTD_R4_PAIR_ADDR_W-1:0] pi_data;
  input logic [FTD_R4_STEPS-1:0] pi_err;
  input logic bm_valid;
  input logic [FTD_R4_PAIR_LLR_W-1:0] bm_rs;
  input logic [FTD_R4_PAIR_LLR_W-1:0] bm_r1;
  input logic [FTD_R4_PAIR_LLR_W-1:0] bm_r2;
  input logic [FTD_R4_PAIR_LLR_W-1:0] bm_r3;
  input logic [FTD_R4_PAIR_TX_W-1:0] bm_tx;
  input logic [FTD_N_W-1:0] bm_k;
  input logic bm_single;
  input logic bm_last;
  input logic core_ready;
  input logic [FTD_R4_STEPS-1:0] xw_valid;
  input logic [FTD_R4_PAIR_ADDR_W-1:0] xw_addr;
  input logic [FTD_R4_PAIR_EXT_W-1:0] xw_data;
  input logic half_done;

  // Unit under proof
  logic pi_ready;
  logic bm_ready;
  logic in_valid;
  logic [FTD_R4_PAIR_EXT_W-1:0] in_apri;
  logic [FTD_R4_PAIR_LLR_W-1:0] in_rs;
  logic [FTD_R4_PAIR_LLR_W-1:0] in_r1;
  logic [FTD_R4_PAIR_LLR_W-1:0] in_r2;
  logic [FTD_R4_PAIR_LLR_W-1:0] in_r3;
  logic [FTD_R4_PAIR_TX_W-1:0] in_tx;
  logic [FTD_R4_PAIR_ADDR_W-1:0] in_addr;
  logic in_single;
  logic hold;
  logic starve;
  logic xw_done;
  logic abandoned;
  logic table_err;

  ftd_pi_xbank u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(n),
      .ftd_seq_half_start(half_start),
      .ftd_seq_half_c2(half_c2),
      .ftd_seq_half_first(half_first),
      .ftd_pi_addr_valid(pi_valid),
      .ftd_pi_addr_ready(pi_ready),
      .ftd_pi_addr_data(pi_data),
      .ftd_pi_addr_err(pi_err),
      .ftd_bm_pair_valid(bm_valid),
      .ftd_bm_pair_ready(bm_ready),
      .ftd_bm_pair_rs(bm_rs),
      .ftd_bm_pair_r1(bm_r1),
      .ftd_bm_pair_r2(bm_r2),
      .ftd_bm_pair_r3(bm_r3),
      .ftd_bm_pair_tx(bm_tx),
      .ftd_bm_pair_k(bm_k),
      .ftd_bm_pair_single(bm_single),
      .ftd_bm_pair_last(bm_last),
      .ftd_siso_in_valid(in_valid),
      .ftd_siso_in_ready(core_ready),
      .ftd_siso_in_apri(in_apri),
      .ftd_siso_in_rs(in_rs),
      .ftd_siso_in_r1(in_r1),
      .ftd_siso_in_r2(in_r2),
      .ftd_siso_in_r3(in_r3),
      .ftd_siso_in_tx(in_tx),
      .ftd_siso_in_addr(in_addr),
      .ftd_siso_in_single(in_single),
      .ftd_llr_xw_valid(xw_valid),
      .ftd_llr_xw_addr(xw_addr),
      .ftd_llr_xw_data(xw_data),
      .ftd_llr_half_done(half_done),
      .ftd_eng_hold(hold),
      .ftd_eng_starve(starve),
      .ftd_pi_xw_done(xw_done),
      .ftd_eng_abandoned(abandoned),
      .ftd_eng_table_err(table_err)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Fix N, the watched address and the step that carries it in constituent 2
  logic [3*FTD_N_W-1:0] fixed_first;

  always @(posedge clk) begin
    if (!started) begin
      fixed_first <= {n, watched, watched_slot};
    end
  end

  always @(*) begin
    assume ((n >= FTD_N_W'(N_LOW)) && (n <= FTD_N_W'(N_HIGH)));
    assume ((watched < n) && (watched_slot < n));
    if (started) begin
      assume ({n, watched, watched_slot} == fixed_first);
    end
  end

  // Keep the watched word in the RAM of its bank
  logic [FTD_EXT_W-1:0] ram_watched_data[FTD_R4_XBANKS];

  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_watch
    assign ram_watched_data[bank] = u_dut.g_read[bank].u_ram.watched_data;

    always @(*) begin
      if (watched[BANK_W-1:0] == BANK_W'(bank)) begin
        assume (u_dut.g_read[bank].u_ram.watched_addr == watched[FTD_N_W-1:BANK_W]);
      end
    end
  end

  // Follow the half on every interface
  logic [FTD_N_W-1:0] pairs;
  logic take;
  logic stream_take;
  logic running;
  logic done_seen;
  logic [FTD_N_W-1:0] pairs_taken;
  logic [FTD_N_W-1:0] transfers;
  logic bad_offered;
  logic watched_taken;
  logic watched_made;
  logic watched_accepted;
  logic watched_read;
  logic watched_landed;
  logic watched_checked;
  logic [4:0] pending;
  logic [FTD_EXT_W-1:0] shadow;
  logic shadow_known;
  logic c2_before;
  logic first_before;

  assign pairs = (n + 1'b1) >> 1;
  assign take = in_valid && core_ready;
  assign stream_take = pi_valid && pi_ready;

  // Pair and stream positions of this cycle
  logic [FTD_N_W-1:0] pair_k;
  logic pair_last;
  logic pair_single;
  logic [FTD_N_W-1:0] low_position;
  logic [FTD_N_W-1:0] high_position;
  logic high_used;
  logic entry_bad;
  logic stream_needed;

  assign pair_k = pairs_taken << 1;
  assign pair_last = (pairs_taken == pairs - 1'b1);
  assign pair_single = n[0] && pair_last;
  assign low_position = transfers << 1;
  assign high_position = low_position + 1'b1;
  assign high_used = (high_position < n);
  assign entry_bad = pi_err[0] || (pi_err[1] && high_used);
  assign stream_needed = running && half_c2 && !abandoned && (transfers < pairs);

  // Addresses handed to the core and written by the output stage
  logic [FTD_N_W-1:0] in_addr_low;
  logic [FTD_N_W-1:0] in_addr_high;
  logic [FTD_EXT_W-1:0] in_apri_low;
  logic [FTD_EXT_W-1:0] in_apri_high;
  logic [FTD_N_W-1:0] pi_low;
  logic [FTD_N_W-1:0] pi_high;
  logic [FTD_N_W-1:0] write_addr[FTD_R4_STEPS];
  logic [FTD_EXT_W-1:0] write_data[FTD_R4_STEPS];
  logic [FTD_R4_STEPS-1:0] write_watched;
  logic [FTD_R4_STEPS-1:0] write_accepted;
  logic taken_watched;

  assign in_addr_low = in_addr[0+:FTD_N_W];
  assign in_addr_high = in_addr[FTD_N_W+:FTD_N_W];
  assign in_apri_low = in_apri[0+:FTD_EXT_W];
  assign in_apri_high = in_apri[FTD_EXT_W+:FTD_EXT_W];
  assign pi_low = pi_data[0+:FTD_N_W];
  assign pi_high = pi_data[FTD_N_W+:FTD_N_W];
  assign taken_watched = take && ((in_addr_low == watched) || (!in_single && (in_addr_high == watched)));

  for (genvar step = 0; step < FTD_R4_STEPS; step++) begin : g_write
    assign write_addr[step] = xw_addr[step*FTD_N_W+:FTD_N_W];
    assign write_data[step] = xw_data[step*FTD_EXT_W+:FTD_EXT_W];
    assign write_watched[step] = xw_valid[step] && (write_addr[step] == watched);
    assign write_accepted[step] = xw_valid[step] && !hold && !abandoned;
  end

  // Bank accesses of the watched address and of all addresses
  logic read_watched;
  logic land_watched;
  logic [FTD_R4_XBANKS-1:0] bank_read;
  logic [FTD_R4_XBANKS-1:0] bank_write;
  logic [FTD_R4_XBANKS-1:0] bank_read_watched;
  logic [FTD_R4_XBANKS-1:0] bank_write_watched;
  logic [FTD_R4_XBANKS-1:0] bank_read_inside;
  logic [FTD_R4_XBANKS-1:0] bank_write_inside;
  logic [FTD_R4_XBANKS-1:0] read_queue_empty;
  logic [FTD_R4_XBANKS-1:0] write_queue_empty;
  logic [COUNT_W-1:0] write_count[FTD_R4_XBANKS];
  logic [2:0] landed_now;
  logic [1:0] accepted_now;

  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_bank
    logic [FTD_N_W-1:0] read_full;
    logic [FTD_N_W-1:0] write_full;

    assign bank_read[bank] = u_dut.g_read[bank].u_ram.re;
    assign bank_write[bank] = u_dut.g_read[bank].u_ram.we;
    assign read_full = {u_dut.g_read[bank].u_ram.raddr, BANK_W'(bank)};
    assign write_full = {u_dut.g_read[bank].u_ram.waddr, BANK_W'(bank)};
    assign bank_read_inside[bank] = read_full < n;
    assign bank_write_inside[bank] = write_full < n;
    assign bank_read_watched[bank] = bank_read[bank] && (read_full == watched);
    assign bank_write_watched[bank] = bank_write[bank] &&
        ({u_dut.g_read[bank].u_ram.waddr, BANK_W'(bank)} == watched);
    assign read_queue_empty[bank] = (u_dut.g_read[bank].u_queue.count_q == '0);
    assign write_queue_empty[bank] = (u_dut.g_write[bank].u_queue.count_q == '0);
    assign write_count[bank] = u_dut.g_write[bank].u_queue.count_q;
  end

  assign read_watched = |bank_read_watched;
  assign land_watched = |bank_write_watched;
  assign landed_now = 3'(bank_write[0]) + 3'(bank_write[1]) + 3'(bank_write[2]) + 3'(bank_write[3]);
  assign accepted_now = 2'(write_accepted[0]) + 2'(write_accepted[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known <= 1'b0;
      pending <= '0;
    end else begin
      for (int step = 0; step < FTD_R4_STEPS; step++) begin
        if (write_accepted[step] && write_watched[step]) begin
          shadow <= write_data[step];
          shadow_known <= 1'b1;
        end
      end
      pending <= pending + 5'(accepted_now) - 5'(landed_now);
    end
  end

  always @(posedge clk) begin
    c2_before <= half_c2;
    first_before <= half_first;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      done_seen <= 1'b0;
      pairs_taken <= '0;
      transfers <= '0;
      bad_offered <= 1'b0;
      watched_taken <= 1'b0;
      watched_made <= 1'b0;
      watched_accepted <= 1'b0;
      watched_read <= 1'b0;
      watched_landed <= 1'b0;
      watched_checked <= 1'b0;
    end else if (half_start) begin
      running <= 1'b1;
      done_seen <= 1'b0;
      pairs_taken <= '0;
      transfers <= '0;
      bad_offered <= 1'b0;
      watched_taken <= 1'b0;
      watched_made <= 1'b0;
      watched_accepted <= 1'b0;
      watched_read <= 1'b0;
      watched_landed <= 1'b0;
      watched_checked <= 1'b0;
    end else begin
      if (xw_done) begin
        running <= 1'b0;
      end
      if (half_done) begin
        done_seen <= 1'b1;
      end
      if (take) begin
        pairs_taken <= pairs_taken + 1'b1;
      end
      if (stream_take) begin
        transfers <= transfers + 1'b1;
      end
      if (stream_needed && pi_valid && entry_bad) begin
        bad_offered <= 1'b1;
      end
      if (taken_watched) begin
        watched_taken <= 1'b1;
      end
      if ((|write_watched) && !hold) begin
        watched_made <= 1'b1;
      end
      if (|(write_watched & write_accepted)) begin
        watched_accepted <= 1'b1;
      end
      if (read_watched) begin
        watched_read <= 1'b1;
      end
      if (land_watched) begin
        watched_landed <= 1'b1;
      end
      if (taken_watched && shadow_known && !(half_c2 && half_first)) begin
        watched_checked <= 1'b1;
      end
    end
  end

  // Start a half only after the last one ended, and keep its kind
  always @(*) begin
    if (rst_n) begin
      if (half_start) begin
        assume (!running);
      end
      if (running && !half_start) begin
        assume ((half_c2 == c2_before) && (half_first == first_before));
      end
    end
  end

  // Take the pairs of ftd_bm in ascending order, none past the last
  always @(*) begin
    if (rst_n && bm_valid) begin
      assume (running && !half_start && (pairs_taken < pairs));
      assume (bm_k == pair_k);
      assume (bm_single == pair_single);
      assume (bm_last == pair_last);
    end
  end

  // Keep permutation entries below N, with the watched address at its own step
  // Entries of a flagged transfer are never used, so they stay free.
  always @(*) begin
    if (rst_n && stream_needed && !half_start && pi_valid && !entry_bad) begin
      assume (pi_low < n);
      assume ((pi_low == watched) == (low_position == watched_slot));
      if (high_used) begin
        assume (pi_high < n);
        assume ((pi_high == watched) == (high_position == watched_slot));
      end
    end
  end

  // Write each address once from ftd_llr, after the core took its pair
  // A write offered during a hold is offered again, so only an unheld one
  // counts as made.
  always @(*) begin
    if (rst_n) begin
      for (int step = 0; step < FTD_R4_STEPS; step++) begin
        if (xw_valid[step]) begin
          assume (running && !half_start && !done_seen && !half_done);
          assume (write_addr[step] < n);
        end
        if (write_watched[step]) begin
          assume (watched_taken && !watched_made);
        end
      end
      assume (write_watched != 2'b11);
    end
  end

  // End the half of ftd_llr after the last pair, with its writes made
  always @(*) begin
    if (rst_n && half_done) begin
      assume (running && !half_start && !done_seen);
      assume (pairs_taken == pairs);
      assume (!watched_taken || watched_made);
    end
  end

  // Check the bank accesses of the half
  always @(*) begin
    if (rst_n) begin
      if (|bank_read) begin
        assert (running);
      end
      for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
        if (bank_read[bank]) begin
          assert (bank_read_inside[bank]);
        end
        if (bank_write[bank]) begin
          assert (bank_write_inside[bank]);
        end
      end
      if (|bank_write) begin
        assert (running);
      end
      if (read_watched) begin
        assert (!watched_read);
      end
      if (land_watched) begin
        assert (watched_read && !watched_landed);
      end
    end
  end

  // Check that no queue overflows or pops empty
  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_queue
    always @(*) begin
      if (rst_n) begin
        assert (u_dut.g_read[bank].u_queue.count_q + COUNT_W'(u_dut.g_read[bank].u_queue.push_first) +
                COUNT_W'(u_dut.g_read[bank].u_queue.push_second) - COUNT_W'(u_dut.g_read[bank].u_queue.pop)
                <= COUNT_W'(FTD_R4_READ_QUEUE));
        assert (u_dut.g_read[bank].u_queue.count_q <= COUNT_W'(FTD_R4_READ_QUEUE));
        assert (!u_dut.g_read[bank].u_queue.pop || !read_queue_empty[bank]);
        assert ({1'b0, u_dut.g_write[bank].u_queue.count_q} + 4'(u_dut.g_write[bank].u_queue.push_first) +
                4'(u_dut.g_write[bank].u_queue.push_second) - 4'(u_dut.g_write[bank].u_queue.pop)
                <= 4'(FTD_R4_WRITE_QUEUE));
        assert (u_dut.g_write[bank].u_queue.count_q <= COUNT_W'(FTD_R4_WRITE_QUEUE));
        assert (!u_dut.g_write[bank].u_queue.pop || !write_queue_empty[bank]);
      end
    end
  end

  // Follow every reorder slot from allocation to release
  logic [ FTD_R4_SLOTS-1:0] allocated;
  logic [ FTD_R4_SLOTS-1:0] expecting;
  logic [ FTD_R4_SLOTS-1:0] returned;
  logic [FTD_R4_SLOT_W-1:0] alloc_low;
  logic [FTD_R4_SLOT_W-1:0] alloc_high;
  logic [FTD_R4_SLOT_W-1:0] free_low;
  logic [FTD_R4_SLOT_W-1:0] free_high;
  logic [FTD_R4_SLOT_W-1:0] return_slot[FTD_R4_XBANKS];

  assign alloc_low  = {u_dut.alloc_ptr, 1'b0};
  assign alloc_high = {u_dut.alloc_ptr, 1'b1};
  assign free_low   = {u_dut.free_ptr, 1'b0};
  assign free_high  = {u_dut.free_ptr, 1'b1};

  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_return
    assign return_slot[bank] = u_dut.return_slot[bank*FTD_R4_SLOT_W+:FTD_R4_SLOT_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      expecting <= '0;
      returned  <= '0;
    end else begin
      for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
        if (u_dut.return_valid[bank]) begin
          returned[return_slot[bank]] <= 1'b1;
        end
      end
      if (u_dut.issue) begin
        allocated[alloc_low]  <= 1'b1;
        allocated[alloc_high] <= 1'b1;
        expecting[alloc_low]  <= u_dut.read_low;
        expecting[alloc_high] <= u_dut.read_high;
        returned[alloc_low]   <= 1'b0;
        returned[alloc_high]  <= 1'b0;
      end
      if (take) begin
        allocated[free_low]  <= 1'b0;
        allocated[free_high] <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
        if (u_dut.return_valid[bank]) begin
          assert (allocated[return_slot[bank]] && expecting[return_slot[bank]] &&
                  !returned[return_slot[bank]]);
          for (int other = bank + 1; other < FTD_R4_XBANKS; other++) begin
            if (u_dut.return_valid[other]) begin
              assert (return_slot[other] != return_slot[bank]);
            end
          end
        end
      end
      if (u_dut.issue) begin
        assert (!allocated[alloc_low] && !allocated[alloc_high]);
      end
      if (take) begin
        assert (allocated[free_low] && allocated[free_high]);
        assert (!expecting[free_low] || returned[free_low]);
        assert (!expecting[free_high] || returned[free_high]);
      end
    end
  end

  // Check the stream transfers and the pairs handed to the core
  always @(*) begin
    if (rst_n) begin
      if (stream_take) begin
        assert (stream_needed && !half_start && !entry_bad);
      end
      if (abandoned && !half_start) begin
        assert (bad_offered);
      end
      if (take) begin
        assert (running && !half_start && (pairs_taken < pairs));
        if (half_c2 && (pairs_taken >= transfers)) begin
          // Pair past a flagged transfer
          assert (abandoned);
          assert (in_addr_low == pair_k);
          assert (in_apri_low == '0);
          if (!pair_single) begin
            assert (in_addr_high == pair_k + 1'b1);
            assert (in_apri_high == '0);
          end
        end else if (half_c2) begin
          // Pair of the permutation stream
          assert ((in_addr_low == watched) == (pair_k == watched_slot));
          if (!pair_single) begin
            assert ((in_addr_high == watched) == (pair_k + 1'b1 == watched_slot));
          end
          if (half_first) begin
            assert (in_apri_low == '0);
            if (!pair_single) begin
              assert (in_apri_high == '0);
            end
          end else begin
            if ((in_addr_low == watched) && shadow_known) begin
              assert (in_apri_low == shadow);
            end
            if (!pair_single && (in_addr_high == watched) && shadow_known) begin
              assert (in_apri_high == shadow);
            end
          end
        end else begin
          // Pair of consecutive steps
          assert (in_addr_low == pair_k);
          if (!pair_single) begin
            assert (in_addr_high == pair_k + 1'b1);
          end
          if ((pair_k == watched) && shadow_known) begin
            assert (in_apri_low == shadow);
          end
          if (!pair_single && (pair_k + 1'b1 == watched) && shadow_known) begin
            assert (in_apri_high == shadow);
          end
        end
      end
    end
  end

  // Check the end of the half
  always @(*) begin
    if (rst_n && xw_done) begin
      assert (running && done_seen && !half_start);
      assert (pending == '0);
      assert ((&read_queue_empty) && (&write_queue_empty));
      assert (allocated == '0);
      if (!abandoned) begin
        assert (watched_read && watched_landed);
      end
      if (half_c2 && !abandoned) begin
        assert (transfers == pairs);
      end
    end
  end

  // Bound the end of the half after the last write
  logic [3:0] done_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait <= '0;
    end else if (half_start || xw_done) begin
      done_wait <= '0;
    end else if (half_done) begin
      done_wait <= 4'd1;
    end else if (done_seen && running) begin
      done_wait <= done_wait + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && running && done_seen && !xw_done) begin
      assert (done_wait < 4'(DONE_BOUND));
    end
  end

  // Offer a complete pair at once, and count every other wait as starved
  logic [3:0] lead_age;
  logic head_ready;
  logic pair_due;
  logic starve_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_age <= '0;
      starve_expected <= 1'b0;
    end else begin
      if (half_start) begin
        lead_age <= '0;
      end else if (((lead_age != '0) || u_dut.issue) && (lead_age != 4'(FTD_R4_READ_LEAD))) begin
        lead_age <= lead_age + 1'b1;
      end
      starve_expected <= pair_due && !head_ready;
    end
  end

  assign head_ready = allocated[free_low] && allocated[free_high] &&
      (!expecting[free_low] || returned[free_low]) && (!expecting[free_high] || returned[free_high]);
  assign pair_due = running && !half_start && (pairs_taken < pairs) && core_ready && !hold &&
      (!half_c2 || (lead_age == 4'(FTD_R4_READ_LEAD)));

  always @(*) begin
    if (rst_n) begin
      if (pair_due && head_ready && bm_valid) begin
        assert (in_valid);
      end
      assert (starve == starve_expected);
    end
  end

  // Bound the wait for the next pair while its neighbours keep moving
  logic moving;

  assign moving = running && !half_start && (pairs_taken < pairs) && core_ready && bm_valid &&
      (!stream_needed || pi_valid);

  if (PROGRESS_CHECK) begin : g_progress
    ftd_pi_xbank_progress #(
        .BOUND(PROGRESS_BOUND)
    ) u_progress (
        .clk(clk),
        .rst_n(rst_n),
        .moving(moving),
        .take(take)
    );
  end

  // Strengthen the properties so that they are inductive
  // These facts hold in every reachable state. They tie the issuer, the
  // slots, the bank queues and the end of the half to the pairs of the half
  // and to the watched address, so that every assertion follows from them.
  localparam int ENTRIES = FTD_R4_SLOTS / FTD_R4_STEPS;
  localparam int ENTRY_W = FTD_R4_SLOT_W - 1;
  localparam int READ_DEPTH = FTD_R4_READ_QUEUE;
  localparam int WRITE_DEPTH = FTD_R4_WRITE_QUEUE;
  localparam int READ_W = FTD_R4_XBANK_ADDR_W + FTD_R4_SLOT_W;
  localparam int WRITE_W = FTD_R4_XBANK_ADDR_W + FTD_EXT_W;
  localparam int READ_ALL = FTD_R4_XBANKS * READ_DEPTH;
  localparam int WRITE_ALL = FTD_R4_XBANKS * WRITE_DEPTH;

  logic settled;
  logic [FTD_N_W-1:0] issued;
  logic [ENTRY_W:0] used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  assign issued = u_dut.issue_k >> 1;
  assign used   = u_dut.used;

  // Requests held in the read queues, with their slots and addresses
  logic [READ_ALL-1:0] read_held;
  logic [FTD_R4_SLOT_W-1:0] read_slot[READ_ALL];
  logic [FTD_N_W-1:0] read_addr[READ_ALL];

  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_read_entry
    for (genvar place = 0; place < READ_DEPTH; place++) begin : g_place
      logic [1:0] index;
      logic [READ_W-1:0] entry;

      assign index = u_dut.g_read[bank].u_queue.read_ptr + 2'(place);
      assign entry = u_dut.g_read[bank].u_queue.entries[index];
      assign read_held[bank*READ_DEPTH+place] = (3'(place) < u_dut.g_read[bank].u_queue.count_q);
      assign read_slot[bank*READ_DEPTH+place] = entry[FTD_R4_SLOT_W-1:0];
      assign read_addr[bank*READ_DEPTH+place] = {entry[READ_W-1:FTD_R4_SLOT_W], BANK_W'(bank)};
    end
  end

  // Writes held in the write queues
  logic [WRITE_ALL-1:0] write_held;
  logic [WRITE_ALL-1:0] write_held_watched;
  logic [FTD_N_W-1:0] held_addr[WRITE_ALL];
  logic [FTD_EXT_W-1:0] held_data[WRITE_ALL];
  logic [4:0] held_watched_count;
  logic [4:0] held_count;

  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_write_entry
    for (genvar place = 0; place < WRITE_DEPTH; place++) begin : g_place
      logic [3:0] sum;
      logic [2:0] index;
      logic [WRITE_W-1:0] entry;

      assign sum = {1'b0, u_dut.g_write[bank].u_queue.read_ptr} + 4'(place);
      assign index = 3'((sum >= 4'(WRITE_DEPTH)) ? sum - 4'(WRITE_DEPTH) : sum);
      assign entry = u_dut.g_write[bank].u_queue.entries[index];
      assign write_held[bank*WRITE_DEPTH+place] = (3'(place) < u_dut.g_write[bank].u_queue.count_q);
      assign held_addr[bank*WRITE_DEPTH+place] = {entry[WRITE_W-1:FTD_EXT_W], BANK_W'(bank)};
      assign held_data[bank*WRITE_DEPTH+place] = entry[FTD_EXT_W-1:0];
      assign write_held_watched[bank*WRITE_DEPTH+place] = write_held[bank*WRITE_DEPTH+place] &&
          (held_addr[bank*WRITE_DEPTH+place] == watched);
    end
  end

  always @(*) begin
    held_watched_count = '0;
    for (int place = 0; place < WRITE_ALL; place++) begin
      held_watched_count = held_watched_count + 5'(write_held_watched[place]);
    end
    held_count = '0;
    for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
      held_count = held_count + 5'(write_count[bank]);
    end
  end

  // Geometry, issuer, writer and end of half
  always @(*) begin
    if (rst_n) begin
      if (settled) begin
        assert (u_dut.last_k == ((n - 1'b1) & ~FTD_N_W'(1)));
        assert (u_dut.n_odd == n[0]);
      end else begin
        assert (!running);
      end
      assert (u_dut.issue_k[0] == 1'b0);
      assert (u_dut.write_k == (pairs_taken << 1));
      assert ((pairs_taken <= issued) && (issued <= pairs));
      assert (used == 4'(issued - pairs_taken));
      assert (used <= 4'(ENTRIES));
      assert (u_dut.alloc_ptr == ENTRY_W'(u_dut.free_ptr + used[ENTRY_W-1:0]));
      assert (transfers <= issued);
      assert (u_dut.lead_count <= 4'(FTD_R4_READ_LEAD));
      assert (lead_age == u_dut.lead_count);
      assert ((u_dut.lead_count == '0) == (u_dut.issue_k == '0));
      assert (pending == held_count);
      assert (u_dut.done_seen == done_seen);
      assert (hold == ((write_count[0] >= 3'd4) || (write_count[1] >= 3'd4) ||
                       (write_count[2] >= 3'd4) || (write_count[3] >= 3'd4)));
      if (running) begin
        assert (u_dut.issue_open == (issued < pairs));
        assert (u_dut.write_open == (pairs_taken < pairs));
        assert (u_dut.done_sent == xw_done);
        if (half_c2) begin
          assert (abandoned == (transfers != issued));
        end else begin
          assert ((transfers == '0) && !abandoned);
        end
        if (done_seen) begin
          assert (pairs_taken == pairs);
          assert (!watched_taken || watched_made);
        end
      end else begin
        assert (!u_dut.issue_open && !u_dut.write_open && (used == '0));
        assert (u_dut.done_sent == done_seen);
        assert (!xw_done && (done_wait == '0));
        assert (u_dut.return_valid == '0);
        assert (held_count == '0);
      end
    end
  end

  // Queue pointers against their counts
  for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_pointer
    logic [3:0] write_end;

    assign write_end = {1'b0, u_dut.g_write[bank].u_queue.read_ptr} + {1'b0, u_dut.g_write[bank].u_queue.count_q};

    always @(*) begin
      if (rst_n) begin
        assert (u_dut.g_read[bank].u_queue.write_ptr ==
                2'(u_dut.g_read[bank].u_queue.read_ptr + u_dut.g_read[bank].u_queue.count_q));
        assert (u_dut.g_write[bank].u_queue.read_ptr < 3'(WRITE_DEPTH));
        assert (u_dut.g_write[bank].u_queue.write_ptr ==
                3'((write_end >= 4'(WRITE_DEPTH)) ? write_end - 4'(WRITE_DEPTH) : write_end));
        assert (u_dut.g_write[bank].u_queue.count_q <= 3'd4);
        if (running && done_seen && !xw_done) begin
          assert ((u_dut.g_write[bank].u_queue.count_q == '0) ||
                  (4'(u_dut.g_write[bank].u_queue.count_q) + done_wait <= 4'(DONE_BOUND - 1)));
        end
      end
    end
  end

  // Slots of each entry in use against the pair it holds
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    localparam logic [FTD_R4_SLOT_W-1:0] LOW = FTD_R4_SLOT_W'(2 * entry);
    localparam logic [FTD_R4_SLOT_W-1:0] HIGH = FTD_R4_SLOT_W'(2 * entry + 1);
    logic [ENTRY_W-1:0] offset;
    logic in_use;
    logic [FTD_N_W-1:0] pair;
    logic [FTD_N_W-1:0] low_step;
    logic [FTD_N_W-1:0] high_step;
    logic flagged;
    logic single;

    assign offset = ENTRY_W'(entry) - u_dut.free_ptr;
    assign in_use = (4'(offset) < used);
    assign pair = pairs_taken + FTD_N_W'(offset);
    assign low_step = pair << 1;
    assign high_step = low_step + 1'b1;
    assign flagged = half_c2 && (pair >= transfers);
    assign single = n[0] && (pair == pairs - 1'b1);

    always @(*) begin
      if (rst_n) begin
        assert (allocated[LOW] == in_use);
        assert (allocated[HIGH] == in_use);
        if (in_use) begin
          assert (u_dut.entry_flagged[entry] == flagged);
          assert (expecting[LOW] == !flagged);
          assert (expecting[HIGH] == (!flagged && !single));
          assert (u_dut.slot_filled[LOW] == (!expecting[LOW] || returned[LOW]));
          assert (u_dut.slot_filled[HIGH] == (!expecting[HIGH] || returned[HIGH]));
          if (!half_c2) begin
            assert (u_dut.slot_addr[LOW] == low_step);
            assert (u_dut.slot_addr[HIGH] == high_step);
          end else if (!flagged) begin
            assert (u_dut.slot_addr[LOW] < n);
            assert ((u_dut.slot_addr[LOW] == watched) == (low_step == watched_slot));
            if (!single) begin
              assert (u_dut.slot_addr[HIGH] < n);
              assert ((u_dut.slot_addr[HIGH] == watched) == (high_step == watched_slot));
            end
          end
          if (!flagged && (u_dut.slot_addr[LOW] == watched)) begin
            assert (!watched_taken);
            if (returned[LOW]) begin
              assert (watched_read);
            end
            if (returned[LOW] && shadow_known) begin
              assert (u_dut.slot_apri[LOW] == shadow);
            end
          end
          if (!flagged && !single && (u_dut.slot_addr[HIGH] == watched)) begin
            assert (!watched_taken);
            if (returned[HIGH]) begin
              assert (watched_read);
            end
            if (returned[HIGH] && shadow_known) begin
              assert (u_dut.slot_apri[HIGH] == shadow);
            end
          end
        end
      end
    end
  end

  // Watched address against the pairs issued and taken
  logic [FTD_N_W-1:0] watched_step;
  logic watched_issued;
  logic watched_passed;

  assign watched_step   = half_c2 ? watched_slot : watched;
  assign watched_issued = (watched_step >> 1) < issued;
  assign watched_passed = (watched_step >> 1) < pairs_taken;

  always @(*) begin
    if (rst_n && running) begin
      if (!watched_issued || (half_c2 && ((watched_step >> 1) >= transfers))) begin
        assert (!watched_read);
      end
      if (watched_passed && !(half_c2 && ((watched_step >> 1) >= transfers))) begin
        assert (watched_read);
      end
      if (!abandoned) begin
        assert (watched_taken == watched_passed);
      end
    end
    if (rst_n) begin
      assert (!watched_landed || watched_accepted);
      assert (!watched_accepted || (watched_made && watched_read));
      assert (!watched_made || watched_taken);
      if (watched_made && !abandoned) begin
        assert (watched_accepted);
      end
      assert (held_watched_count == 5'(watched_accepted && !watched_landed));
      if (!running) begin
        assert (!watched_accepted || watched_landed);
      end
    end
  end

  // Requests in the read queues and in the return stage
  always @(*) begin
    if (rst_n) begin
      for (int place = 0; place < READ_ALL; place++) begin
        if (read_held[place]) begin
          assert (allocated[read_slot[place]] && expecting[read_slot[place]] && !returned[read_slot[place]]);
          assert (u_dut.slot_addr[read_slot[place]] == read_addr[place]);
          if (read_addr[place] == watched) begin
            assert (!watched_read);
          end
          for (int other = place + 1; other < READ_ALL; other++) begin
            if (read_held[other]) begin
              assert (read_slot[other] != read_slot[place]);
            end
          end
          for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
            if (u_dut.return_valid[bank]) begin
              assert (return_slot[bank] != read_slot[place]);
            end
          end
        end
      end
      for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
        if (u_dut.return_valid[bank]) begin
          assert (u_dut.slot_addr[return_slot[bank]][BANK_W-1:0] == BANK_W'(bank));
          if (u_dut.slot_addr[return_slot[bank]] == watched) begin
            assert (watched_read);
            if (shadow_known) begin
              assert (u_dut.read_data[bank*FTD_EXT_W+:FTD_EXT_W] == shadow);
            end
          end
        end
      end
    end
  end

  // Every slot that waits for its read has exactly one request on the way
  for (genvar slot = 0; slot < FTD_R4_SLOTS; slot++) begin : g_waiting
    logic [READ_ALL-1:0] in_queue;
    logic [FTD_R4_XBANKS-1:0] in_return;

    for (genvar place = 0; place < READ_ALL; place++) begin : g_place
      assign in_queue[place] = read_held[place] && (read_slot[place] == FTD_R4_SLOT_W'(slot));
    end

    for (genvar bank = 0; bank < FTD_R4_XBANKS; bank++) begin : g_bank
      assign in_return[bank] = u_dut.return_valid[bank] && (return_slot[bank] == FTD_R4_SLOT_W'(slot));
    end

    always @(*) begin
      if (rst_n && allocated[slot] && expecting[slot] && !returned[slot]) begin
        assert ((|in_queue) || (|in_return));
      end
    end
  end

  // Writes in the queues and the watched word in its RAM
  always @(*) begin
    if (rst_n) begin
      for (int place = 0; place < WRITE_ALL; place++) begin
        if (write_held[place]) begin
          assert (held_addr[place] < n);
        end
        if (write_held_watched[place]) begin
          assert (shadow_known && (held_data[place] == shadow));
        end
      end
      if (shadow_known && (held_watched_count == '0)) begin
        for (int bank = 0; bank < FTD_R4_XBANKS; bank++) begin
          if (watched[BANK_W-1:0] == BANK_W'(bank)) begin
            assert (ram_watched_data[bank] == shadow);
          end
        end
      end
    end
  end

  // Reach a checked a-priori at the end of a half, and an abandoned half
  always @(posedge clk) begin
    if (rst_n) begin
      cover (xw_done && !abandoned && watched_checked && watched_landed);
      cover (xw_done && abandoned);
    end
  end

endmodule
