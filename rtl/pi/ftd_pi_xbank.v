// Banked extrinsic access of one engine

module ftd_pi_xbank (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_pi_addr_valid,
    ftd_pi_addr_ready,
    ftd_pi_addr_data,
    ftd_pi_addr_err,
    ftd_bm_pair_valid,
    ftd_bm_pair_ready,
    ftd_bm_pair_rs,
    ftd_bm_pair_r1,
    ftd_bm_pair_r2,
    ftd_bm_pair_r3,
    ftd_bm_pair_tx,
    ftd_bm_pair_k,
    ftd_bm_pair_single,
    ftd_bm_pair_last,
    ftd_siso_in_valid,
    ftd_siso_in_ready,
    ftd_siso_in_apri,
    ftd_siso_in_rs,
    ftd_siso_in_r1,
    ftd_siso_in_r2,
    ftd_siso_in_r3,
    ftd_siso_in_tx,
    ftd_siso_in_addr,
    ftd_siso_in_single,
    ftd_llr_xw_valid,
    ftd_llr_xw_addr,
    ftd_llr_xw_data,
    ftd_llr_half_done,
    ftd_eng_hold,
    ftd_eng_starve,
    ftd_pi_xw_done,
    ftd_eng_abandoned,
    ftd_eng_table_err
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  // Queue and slot geometry
  localparam integer ENTRIES = FTD_R4_SLOTS / FTD_R4_STEPS;
  localparam integer ENTRY_W = FTD_R4_SLOT_W - 1;
  localparam integer USED_W = FTD_R4_SLOT_W;
  localparam integer READ_W = FTD_R4_XBANK_ADDR_W + FTD_R4_SLOT_W;
  localparam integer WRITE_W = FTD_R4_XBANK_ADDR_W + FTD_EXT_W;
  localparam integer QUEUE_COUNT_W = 3;
  localparam integer LEAD_W = 4;
  localparam [USED_W-1:0] ENTRIES_ALL = ENTRIES[USED_W-1:0];
  localparam [LEAD_W-1:0] LEAD_DONE = FTD_R4_READ_LEAD[LEAD_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] READ_ROOM = FTD_R4_READ_QUEUE[QUEUE_COUNT_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] HOLD_LEVEL = FTD_R4_HOLD_LEVEL[QUEUE_COUNT_W-1:0];
  localparam [FTD_N_W-1:0] HIGH_STEP = 1;
  localparam [FTD_N_W-1:0] PAIR_STEPS = FTD_R4_STEPS[FTD_N_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  input wire ftd_seq_half_first;
  input wire ftd_pi_addr_valid;
  output wire ftd_pi_addr_ready;
  input wire [FTD_R4_PAIR_ADDR_W-1:0] ftd_pi_addr_data;
  input wire [FTD_R4_STEPS-1:0] ftd_pi_addr_err;
  input wire ftd_bm_pair_valid;
  output wire ftd_bm_pair_ready;
  input wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_rs;
  input wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r1;
  input wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r2;
  input wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r3;
  input wire [FTD_R4_PAIR_TX_W-1:0] ftd_bm_pair_tx;
  input wire [FTD_N_W-1:0] ftd_bm_pair_k;
  input wire ftd_bm_pair_single;
  input wire ftd_bm_pair_last;
  output wire ftd_siso_in_valid;
  input wire ftd_siso_in_ready;
  output wire [FTD_R4_PAIR_EXT_W-1:0] ftd_siso_in_apri;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_siso_in_rs;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_siso_in_r1;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_siso_in_r2;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_siso_in_r3;
  output wire [FTD_R4_PAIR_TX_W-1:0] ftd_siso_in_tx;
  output wire [FTD_R4_PAIR_ADDR_W-1:0] ftd_siso_in_addr;
  output wire ftd_siso_in_single;
  input wire [FTD_R4_STEPS-1:0] ftd_llr_xw_valid;
  input wire [FTD_R4_PAIR_ADDR_W-1:0] ftd_llr_xw_addr;
  input wire [FTD_R4_PAIR_EXT_W-1:0] ftd_llr_xw_data;
  input wire ftd_llr_half_done;
  output reg ftd_eng_hold;
  output reg ftd_eng_starve;
  output reg ftd_pi_xw_done;
  output reg ftd_eng_abandoned;
  output reg ftd_eng_table_err;

  // Half geometry
  reg [FTD_N_W-1:0] last_k;
  reg n_odd;

  // Issuer
  reg issue_open;
  reg [FTD_N_W-1:0] issue_k;
  reg [LEAD_W-1:0] lead_count;
  wire issue_last;
  wire issue_single;
  wire stream_needed;
  wire entry_bad;
  wire skip_read;
  wire [FTD_N_W-1:0] issue_addr_low;
  wire [FTD_N_W-1:0] issue_addr_high;
  wire read_low;
  wire read_high;
  wire [FTD_R4_XBANK_W-1:0] bank_low;
  wire [FTD_R4_XBANK_W-1:0] bank_high;
  wire [FTD_R4_XBANKS-1:0] read_room;
  wire source_ready;
  wire issue;
  wire [FTD_R4_SLOT_W-1:0] slot_low;
  wire [FTD_R4_SLOT_W-1:0] slot_high;

  // Reorder slots
  reg [FTD_EXT_W-1:0] slot_apri[0:FTD_R4_SLOTS-1];
  reg [FTD_N_W-1:0] slot_addr[0:FTD_R4_SLOTS-1];
  reg [FTD_R4_SLOTS-1:0] slot_filled;
  reg [ENTRIES-1:0] entry_flagged;
  reg [ENTRY_W-1:0] alloc_ptr;
  reg [ENTRY_W-1:0] free_ptr;
  reg [USED_W-1:0] used;
  integer slot_index;
  integer return_index;

  // Bank reads
  wire [FTD_R4_XBANKS-1:0] read_pop;
  wire [FTD_R4_XBANKS*READ_W-1:0] read_head;
  wire [FTD_R4_XBANKS*QUEUE_COUNT_W-1:0] read_count;
  wire [FTD_R4_XBANKS*FTD_EXT_W-1:0] read_data;
  reg [FTD_R4_XBANKS-1:0] return_valid;
  reg [FTD_R4_XBANKS*FTD_R4_SLOT_W-1:0] return_slot;

  // Writer
  reg write_open;
  reg [FTD_N_W-1:0] write_k;
  wire lead_met;
  wire [FTD_R4_SLOT_W-1:0] head_low;
  wire [FTD_R4_SLOT_W-1:0] head_high;
  wire head_complete;
  wire head_flagged;
  wire zero_low;
  wire zero_high;
  wire take;

  // Bank writes
  wire [FTD_R4_STEPS-1:0] write_accept;
  wire [FTD_R4_XBANKS-1:0] write_pop;
  wire [FTD_R4_XBANKS*WRITE_W-1:0] write_head;
  wire [FTD_R4_XBANKS*QUEUE_COUNT_W-1:0] write_count;
  wire [FTD_R4_XBANKS-1:0] write_level;
  wire writes_empty;

  // End of half
  reg done_seen;
  reg done_sent;

  // Pair count of the half from N
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_k <= {FTD_N_W{1'b0}};
      n_odd  <= 1'b0;
    end else begin
      last_k <= (ftd_csr_n - 1'b1) & ~{{(FTD_N_W - 1) {1'b0}}, 1'b1};
      n_odd  <= ftd_csr_n[0];
    end
  end

  // Choose the addresses of the next pair
  // A flag on the high entry of a single pair belongs to no step, so it is
  // ignored. A flagged pair and every pair after it make no access.
  assign issue_last = (issue_k == last_k);
  assign issue_single = issue_last && n_odd;
  assign stream_needed = ftd_seq_half_c2 && !ftd_eng_abandoned;
  assign entry_bad = stream_needed && ftd_pi_addr_valid &&
      (ftd_pi_addr_err[0] || (ftd_pi_addr_err[1] && !issue_single));
  assign skip_read = ftd_seq_half_c2 && (ftd_eng_abandoned || entry_bad);
  assign issue_addr_low = ftd_seq_half_c2 ? ftd_pi_addr_data[0+:FTD_N_W] : issue_k;
  assign issue_addr_high = ftd_seq_half_c2 ? ftd_pi_addr_data[FTD_N_W+:FTD_N_W] : (issue_k | HIGH_STEP);
  assign read_low = !skip_read;
  assign read_high = !skip_read && !issue_single;
  assign bank_low = issue_addr_low[FTD_R4_XBANK_W-1:0];
  assign bank_high = issue_addr_high[FTD_R4_XBANK_W-1:0];

  // Check the room in each read queue, counting the entry it serves now
  genvar bank;
  generate
    for (bank = 0; bank < FTD_R4_XBANKS; bank = bank + 1) begin : g_room
      wire [QUEUE_COUNT_W-1:0] count_now;
      wire [QUEUE_COUNT_W-1:0] count_left;
      wire [QUEUE_COUNT_W-1:0] arriving;

      assign count_now = read_count[bank*QUEUE_COUNT_W+:QUEUE_COUNT_W];
      assign count_left = count_now - {{(QUEUE_COUNT_W - 1) {1'b0}}, read_pop[bank]};
      assign arriving = {{(QUEUE_COUNT_W - 1) {1'b0}}, read_low && (bank_low == bank)} +
          {{(QUEUE_COUNT_W - 1) {1'b0}}, read_high && (bank_high == bank)};
      assign read_room[bank] = (count_left + arriving) <= READ_ROOM;
    end
  endgenerate

  // Issue one pair per cycle
  assign source_ready = !stream_needed || ftd_pi_addr_valid;
  assign issue = issue_open && (used != ENTRIES_ALL) && source_ready && (&read_room);
  assign ftd_pi_addr_ready = issue && stream_needed && !entry_bad;
  assign slot_low = {alloc_ptr, 1'b0};
  assign slot_high = {alloc_ptr, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_open <= 1'b0;
      issue_k <= {FTD_N_W{1'b0}};
      lead_count <= {LEAD_W{1'b0}};
      ftd_eng_abandoned <= 1'b0;
      ftd_eng_table_err <= 1'b0;
    end else if (ftd_seq_half_start) begin
      issue_open <= 1'b1;
      issue_k <= {FTD_N_W{1'b0}};
      lead_count <= {LEAD_W{1'b0}};
      ftd_eng_abandoned <= 1'b0;
      ftd_eng_table_err <= 1'b0;
    end else begin
      if (issue) begin
        issue_open <= !issue_last;
        issue_k <= issue_k + PAIR_STEPS;
      end
      if ((issue && (lead_count == {LEAD_W{1'b0}})) ||
          ((lead_count != {LEAD_W{1'b0}}) && (lead_count != LEAD_DONE))) begin
        lead_count <= lead_count + 1'b1;
      end
      if (issue && entry_bad) begin
        ftd_eng_abandoned <= 1'b1;
      end
      ftd_eng_table_err <= issue && entry_bad;
    end
  end

  // Read queues and banks
  generate
    for (bank = 0; bank < FTD_R4_XBANKS; bank = bank + 1) begin : g_read
      wire [READ_W-1:0] head;

      ftd_pi_xqueue #(
          .WIDTH(READ_W),
          .DEPTH(FTD_R4_READ_QUEUE),
          .COUNT_WIDTH(QUEUE_COUNT_W)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_first(issue && read_low && (bank_low == bank)),
          .data_first({issue_addr_low[FTD_N_W-1:FTD_R4_XBANK_W], slot_low}),
          .push_second(issue && read_high && (bank_high == bank)),
          .data_second({issue_addr_high[FTD_N_W-1:FTD_R4_XBANK_W], slot_high}),
          .pop(read_pop[bank]),
          .head(head),
          .count(read_count[bank*QUEUE_COUNT_W+:QUEUE_COUNT_W])
      );

      assign read_pop[bank] = (read_count[bank*QUEUE_COUNT_W+:QUEUE_COUNT_W] != {QUEUE_COUNT_W{1'b0}});
      assign read_head[bank*READ_W+:READ_W] = head;

      ftd_ram_1r1w #(
          .WIDTH(FTD_EXT_W),
          .DEPTH(FTD_R4_XBANK_WORDS),
          .ADDR_WIDTH(FTD_R4_XBANK_ADDR_W)
      ) u_ram (
          .clk(clk),
          .re(read_pop[bank]),
          .raddr(head[FTD_R4_SLOT_W+:FTD_R4_XBANK_ADDR_W]),
          .rdata(read_data[bank*FTD_EXT_W+:FTD_EXT_W]),
          .we(write_pop[bank]),
          .waddr(write_head[bank*WRITE_W+FTD_EXT_W+:FTD_R4_XBANK_ADDR_W]),
          .wdata(write_head[bank*WRITE_W+:FTD_EXT_W])
      );
    end
  endgenerate

  // Tag each bank read with its slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= {FTD_R4_XBANKS{1'b0}};
    end else begin
      return_valid <= read_pop;
    end
  end

  always @(posedge clk) begin
    for (return_index = 0; return_index < FTD_R4_XBANKS; return_index = return_index + 1) begin
      return_slot[return_index*FTD_R4_SLOT_W+:FTD_R4_SLOT_W] <=
          read_head[return_index*READ_W+:FTD_R4_SLOT_W];
    end
  end

  // Allocate, fill and free the slots
  // Allocation sets the filled flag of a slot that needs no read and clears
  // the others, so a freed slot keeps its stale flag until it is reused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_filled <= {FTD_R4_SLOTS{1'b0}};
      entry_flagged <= {ENTRIES{1'b0}};
      alloc_ptr <= {ENTRY_W{1'b0}};
      free_ptr <= {ENTRY_W{1'b0}};
      used <= {USED_W{1'b0}};
    end else begin
      for (slot_index = 0; slot_index < FTD_R4_SLOTS; slot_index = slot_index + 1) begin
        for (return_index = 0; return_index < FTD_R4_XBANKS; return_index = return_index + 1) begin
          if (return_valid[return_index] &&
              (return_slot[return_index*FTD_R4_SLOT_W+:FTD_R4_SLOT_W] == slot_index[FTD_R4_SLOT_W-1:0])) begin
            slot_filled[slot_index] <= 1'b1;
          end
        end
      end
      if (issue) begin
        slot_filled[slot_low] <= !read_low;
        slot_filled[slot_high] <= !read_high;
        entry_flagged[alloc_ptr] <= skip_read;
        alloc_ptr <= alloc_ptr + 1'b1;
      end
      if (take) begin
        free_ptr <= free_ptr + 1'b1;
      end
      used <= used + {{(USED_W - 1) {1'b0}}, issue} - {{(USED_W - 1) {1'b0}}, take};
    end
  end

  always @(posedge clk) begin
    for (slot_index = 0; slot_index < FTD_R4_SLOTS; slot_index = slot_index + 1) begin
      for (return_index = 0; return_index < FTD_R4_XBANKS; return_index = return_index + 1) begin
        if (return_valid[return_index] &&
            (return_slot[return_index*FTD_R4_SLOT_W+:FTD_R4_SLOT_W] == slot_index[FTD_R4_SLOT_W-1:0])) begin
          slot_apri[slot_index] <= read_data[return_index*FTD_EXT_W+:FTD_EXT_W];
        end
      end
    end
    if (issue) begin
      slot_addr[slot_low]  <= issue_addr_low;
      slot_addr[slot_high] <= issue_addr_high;
    end
  end

  // Hand complete pairs to the core in step order
  assign lead_met = !ftd_seq_half_c2 || (lead_count == LEAD_DONE);
  assign head_low = {free_ptr, 1'b0};
  assign head_high = {free_ptr, 1'b1};
  assign head_complete = (used != {USED_W{1'b0}}) && slot_filled[head_low] && slot_filled[head_high];
  assign head_flagged = entry_flagged[free_ptr];
  assign ftd_siso_in_valid = write_open && lead_met && head_complete && ftd_bm_pair_valid && !ftd_eng_hold;
  assign take = ftd_siso_in_valid && ftd_siso_in_ready;
  assign ftd_bm_pair_ready = take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      write_k <= {FTD_N_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      write_open <= 1'b1;
      write_k <= {FTD_N_W{1'b0}};
    end else if (take) begin
      write_open <= (write_k != last_k);
      write_k <= write_k + PAIR_STEPS;
    end
  end

  // Zero the a-priori in the first half and on pairs without access
  assign zero_low = (ftd_seq_half_c2 && ftd_seq_half_first) || head_flagged;
  assign zero_high = zero_low || ftd_bm_pair_single;
  assign ftd_siso_in_apri[0+:FTD_EXT_W] = zero_low ? {FTD_EXT_W{1'b0}} : slot_apri[head_low];
  assign ftd_siso_in_apri[FTD_EXT_W+:FTD_EXT_W] = zero_high ? {FTD_EXT_W{1'b0}} : slot_apri[head_high];
  assign ftd_siso_in_addr = head_flagged ? {ftd_bm_pair_k | HIGH_STEP, ftd_bm_pair_k} :
      {slot_addr[head_high], slot_addr[head_low]};
  assign ftd_siso_in_rs = ftd_bm_pair_rs;
  assign ftd_siso_in_r1 = ftd_bm_pair_r1;
  assign ftd_siso_in_r2 = ftd_bm_pair_r2;
  assign ftd_siso_in_r3 = ftd_bm_pair_r3;
  assign ftd_siso_in_tx = ftd_bm_pair_tx;
  assign ftd_siso_in_single = ftd_bm_pair_single;

  // Report a core that waits on an incomplete pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_eng_starve <= 1'b0;
    end else begin
      ftd_eng_starve <= write_open && lead_met && !head_complete && ftd_siso_in_ready && !ftd_eng_hold;
    end
  end

  // Take the writes of an unheld cycle
  // The writes of an abandoned half are dropped, because its later pairs
  // carry step indices that were never read.
  assign write_accept = (ftd_eng_hold || ftd_eng_abandoned) ? {FTD_R4_STEPS{1'b0}} : ftd_llr_xw_valid;

  generate
    for (bank = 0; bank < FTD_R4_XBANKS; bank = bank + 1) begin : g_write
      wire push_low;
      wire push_high;
      wire [QUEUE_COUNT_W-1:0] count_now;
      wire [QUEUE_COUNT_W-1:0] count_next;

      assign push_low  = write_accept[0] && (ftd_llr_xw_addr[0+:FTD_R4_XBANK_W] == bank);
      assign push_high = write_accept[1] && (ftd_llr_xw_addr[FTD_N_W+:FTD_R4_XBANK_W] == bank);

      ftd_pi_xqueue #(
          .WIDTH(WRITE_W),
          .DEPTH(FTD_R4_WRITE_QUEUE),
          .COUNT_WIDTH(QUEUE_COUNT_W)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_first(push_low),
          .data_first({
            ftd_llr_xw_addr[FTD_R4_XBANK_W+:FTD_R4_XBANK_ADDR_W], ftd_llr_xw_data[0+:FTD_EXT_W]
          }),
          .push_second(push_high),
          .data_second({
            ftd_llr_xw_addr[FTD_N_W+FTD_R4_XBANK_W+:FTD_R4_XBANK_ADDR_W],
            ftd_llr_xw_data[FTD_EXT_W+:FTD_EXT_W]
          }),
          .pop(write_pop[bank]),
          .head(write_head[bank*WRITE_W+:WRITE_W]),
          .count(count_now)
      );

      assign write_pop[bank] = (count_now != {QUEUE_COUNT_W{1'b0}});
      assign count_next = count_now + {{(QUEUE_COUNT_W - 1) {1'b0}}, push_low} +
          {{(QUEUE_COUNT_W - 1) {1'b0}}, push_high} - {{(QUEUE_COUNT_W - 1) {1'b0}}, write_pop[bank]};
      assign write_level[bank] = (count_next >= HOLD_LEVEL);
      assign write_count[bank*QUEUE_COUNT_W+:QUEUE_COUNT_W] = count_now;
    end
  endgenerate

  // Hold the engine from the level the queues will have next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_eng_hold <= 1'b0;
    end else begin
      ftd_eng_hold <= |write_level;
    end
  end

  // Signal the end of the half once every write has reached its bank
  assign writes_empty = (write_count == {(FTD_R4_XBANKS * QUEUE_COUNT_W) {1'b0}}) && (write_accept == {FTD_R4_STEPS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
      done_sent <= 1'b0;
      ftd_pi_xw_done <= 1'b0;
    end else if (ftd_seq_half_start) begin
      done_seen <= 1'b0;
      done_sent <= 1'b0;
      ftd_pi_xw_done <= 1'b0;
    end else begin
      if (ftd_llr_half_done) begin
        done_seen <= 1'b1;
      end
      ftd_pi_xw_done <= (done_seen || ftd_llr_half_done) && !done_sent && writes_empty;
      if ((done_seen || ftd_llr_half_done) && writes_empty) begin
        done_sent <= 1'b1;
      end
    end
  end

  // Pair flags the unit does not need
  wire unused_xbank;
  assign unused_xbank = ftd_bm_pair_last;

endmodule
