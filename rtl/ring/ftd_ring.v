// Staging ring

module ftd_ring #(
    parameter ENGINES = 4,
    parameter LANES   = 2,
    parameter RADIX   = 2,
    // Symbols held, smaller only in the reduced layout
    parameter SYMBOLS = 109520
) (
    clk,
    rst_n,
    ftd_in_llr_valid,
    ftd_in_llr_data,
    ftd_in_llr_index,
    ftd_in_flush_done,
    ftd_sync_desc_valid,
    ftd_sync_desc_start,
    ftd_sync_desc_time,
    ftd_sync_desc_snr,
    ftd_sync_desc_slip,
    ftd_sync_desc_flags,
    ftd_sync_desc_slot,
    ftd_csr_cw_len,
    ftd_ctl_assign,
    ftd_ctl_assign_engine,
    ftd_ring_head_ready,
    ftd_ring_head_time,
    ftd_ring_head_snr,
    ftd_ring_head_slip,
    ftd_ring_head_flags,
    ftd_ring_head_slot,
    ftd_ring_drop_valid,
    ftd_ring_drop_time,
    ftd_ring_drop_slot,
    ftd_ring_copy_valid,
    ftd_ring_copy_data,
    ftd_ring_copy_first,
    ftd_ring_copy_last,
    ftd_ring_copy_engine,
    ftd_ring_fill,
    ftd_ring_idle
);

  `include "ftd_defs.vh"
  `include "ftd_plumb_defs.vh"
  `include "ftd_radix4_defs.vh"

  // Ring word
  localparam integer RING_LANES = (RADIX == 4) ? FTD_R4_LANES : FTD_RING_LANES;
  localparam integer LANE_W = $clog2(RING_LANES);
  localparam integer WORD_W = (RADIX == 4) ? FTD_R4_WORD_W : FTD_RING_WORD_W;
  localparam integer RING_WORDS_INT = SYMBOLS / RING_LANES;
  localparam integer ADDR_W = (RADIX == 4) ? FTD_R4_RING_ADDR_W : FTD_RING_ADDR_W;
  localparam integer WORD_POS_W = FTD_RING_POS_W - LANE_W;

  localparam integer PARTS = RING_LANES / LANES;
  localparam integer BEAT_W = LANES * FTD_LLR_W;
  localparam integer PACK_W = WORD_W - BEAT_W;
  localparam integer LAST_PART_INT = RING_LANES - LANES;
  localparam integer LAST_WORD_INT = RING_WORDS_INT - 1;
  localparam integer LAP_INT = 2 * SYMBOLS;
  localparam integer WORD_LAP_INT = LAP_INT / FTD_RING_LANES;
  localparam integer GUARD_DIST_INT = SYMBOLS - FTD_RING_GUARD;
  localparam integer LAST_POS_INT = LAP_INT - LANES;
  localparam integer AHEAD_INT = LAP_INT - FTD_RING_AHEAD;
  localparam integer WORD_AHEAD_INT = WORD_LAP_INT - FTD_RING_WORD_AHEAD;
  localparam integer FILL_MAX_INT = (1 << FTD_FILL_W) - 1;
  localparam [LANE_W-1:0] LAST_PART_LANE = LAST_PART_INT[LANE_W-1:0];
  localparam [LANE_W-1:0] LANE_STEP = LANES[LANE_W-1:0];
  localparam [ADDR_W-1:0] LAST_WORD = LAST_WORD_INT[ADDR_W-1:0];
  localparam [ADDR_W-1:0] RING_WORDS_ADDR = RING_WORDS_INT[ADDR_W-1:0];
  localparam [FTD_RING_POS_W-1:0] LAST_POS = LAST_POS_INT[FTD_RING_POS_W-1:0];
  localparam [FTD_RING_POS_W-1:0] POS_STEP = LANES[FTD_RING_POS_W-1:0];
  localparam [FTD_RING_POS_W-1:0] LAP = LAP_INT[FTD_RING_POS_W-1:0];
  localparam [FTD_RING_POS_W-1:0] AHEAD_DIST = AHEAD_INT[FTD_RING_POS_W-1:0];
  localparam [FTD_RING_POS_W-1:0] GUARD_DIST = GUARD_DIST_INT[FTD_RING_POS_W-1:0];
  localparam [FTD_RING_DELTA_W-1:0] INDEX_STEP = LANES[FTD_RING_DELTA_W-1:0];
  localparam signed [FTD_RING_DELTA_W+1:0] LAP_WIDE = LAP_INT[FTD_RING_DELTA_W+1:0];
  localparam [FTD_RING_WORD_POS_W-1:0] WORD_LAP = WORD_LAP_INT[FTD_RING_WORD_POS_W-1:0];
  localparam [FTD_RING_WORD_POS_W-1:0] WORD_AHEAD_DIST = WORD_AHEAD_INT[FTD_RING_WORD_POS_W-1:0];
  localparam [FTD_RING_WORD_POS_W-1:0] FILL_MAX = FILL_MAX_INT[FTD_RING_WORD_POS_W-1:0];
  localparam [WORD_POS_W-1:0] RING_WORDS = RING_WORDS_INT[WORD_POS_W-1:0];
  localparam integer START_LSB = FTD_DESC_CTX_W;
  localparam integer TIME_LSB = FTD_SNR_W + FTD_DESC_SLIP_W + FTD_DESC_FLAGS_W;
  localparam integer SNR_LSB = FTD_DESC_SLIP_W + FTD_DESC_FLAGS_W;
  localparam integer SLIP_LSB = FTD_DESC_FLAGS_W;
  localparam integer CODE_SLOTS = 2;
  localparam integer ENTRY_W = FTD_DESC_W + 1;

  input wire clk;
  input wire rst_n;
  input wire ftd_in_llr_valid;
  input wire [BEAT_W-1:0] ftd_in_llr_data;
  input wire [FTD_SYMIDX_W-1:0] ftd_in_llr_index;
  input wire ftd_in_flush_done;
  input wire ftd_sync_desc_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_desc_start;
  input wire [FTD_TIME_W-1:0] ftd_sync_desc_time;
  input wire [FTD_SNR_W-1:0] ftd_sync_desc_snr;
  input wire [FTD_SLIP_W-1:0] ftd_sync_desc_slip;
  input wire [FTD_FLAGS_W-1:0] ftd_sync_desc_flags;
  input wire ftd_sync_desc_slot;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  input wire ftd_ctl_assign;
  input wire [ENGINES-1:0] ftd_ctl_assign_engine;
  output wire ftd_ring_head_ready;
  output wire [FTD_TIME_W-1:0] ftd_ring_head_time;
  output wire [FTD_SNR_W-1:0] ftd_ring_head_snr;
  output wire [FTD_SLIP_W-1:0] ftd_ring_head_slip;
  output wire [FTD_FLAGS_W-1:0] ftd_ring_head_flags;
  output wire ftd_ring_head_slot;
  output reg ftd_ring_drop_valid;
  output reg [FTD_TIME_W-1:0] ftd_ring_drop_time;
  output reg ftd_ring_drop_slot;
  output wire ftd_ring_copy_valid;
  output wire [WORD_W-1:0] ftd_ring_copy_data;
  output wire ftd_ring_copy_first;
  output wire ftd_ring_copy_last;
  output wire [ENGINES-1:0] ftd_ring_copy_engine;
  output reg [FTD_FILL_W-1:0] ftd_ring_fill;
  output wire ftd_ring_idle;

  // Write position
  reg [LANE_W-1:0] write_lane;
  reg [ADDR_W-1:0] write_word;
  reg [FTD_RING_POS_W-1:0] write_pos;
  reg [FTD_RING_DELTA_W-1:0] write_index;
  reg [PACK_W-1:0] pack;
  wire word_done;
  wire tail_write;
  reg tail_held;
  reg [FTD_RING_POS_W-1:0] tail_pos;
  wire [2*(FTD_SYMIDX_W-FTD_RING_DELTA_W)+FTD_SLIP_W-FTD_DESC_SLIP_W+FTD_FLAGS_W-FTD_DESC_FLAGS_W-1:0] unused_desc_bits;

  // Descriptor intake
  reg desc_valid_s1;
  reg [FTD_RING_DELTA_W-1:0] desc_delta_s1;
  reg [FTD_RING_POS_W-1:0] desc_pos_s1;
  reg [FTD_DESC_CTX_W-1:0] desc_ctx_s1;
  reg desc_slot_s1;
  reg push_valid;
  reg push_recent;
  reg [ENTRY_W-1:0] push_entry;
  wire push_ready;
  wire signed [FTD_RING_DELTA_W+1:0] desc_pos_wide;
  wire signed [FTD_RING_DELTA_W+1:0] desc_delta_wide;
  wire signed [FTD_RING_DELTA_W+1:0] start_raw;
  reg [FTD_RING_POS_W-1:0] start_pos;

  // Queue head
  wire head_valid;
  wire [ENTRY_W-1:0] head_entry;
  wire [FTD_DESC_COUNT_W-1:0] queue_count;
  wire [FTD_RING_POS_W-1:0] head_start;
  reg [FTD_RING_POS_W-1:0] head_start_s1;
  reg head_slot_s1;
  reg head_present_s1;
  reg head_ok_s1;
  reg head_ok_s2;
  reg head_ready_s2;
  reg head_guard_s2;

  // Head distances
  wire signed [FTD_RING_POS_W:0] write_wide;
  wire signed [FTD_RING_POS_W:0] commit_wide;
  wire signed [FTD_RING_POS_W:0] head_wide;
  wire signed [FTD_RING_POS_W:0] write_diff;
  wire signed [FTD_RING_POS_W:0] commit_diff;
  wire [FTD_RING_POS_W-1:0] write_dist;
  wire [FTD_RING_POS_W-1:0] commit_dist;
  wire [FTD_RING_POS_W-1:0] commit_pos;
  wire [FTD_CW_W-1:0] head_cw_len;
  wire [FTD_CW_W-1:0] head_cw_len_s1;
  wire [FTD_RING_POS_W-1:0] cw_len_pos;

  // Pops
  wire guard_drop;
  wire full_drop;
  wire drop;
  wire pop;

  // Copy
  wire copy_busy;
  reg [FTD_RING_WORD_POS_W-1:0] copy_word_pos;
  wire [WORD_POS_W-1:0] head_word_pos;
  wire [ADDR_W-1:0] head_word;
  wire ram_re;
  wire [ADDR_W-1:0] ram_raddr;
  wire [WORD_W-1:0] ram_rdata;

  // Fill
  wire [FTD_RING_WORD_POS_W-1:0] oldest_word_pos;
  wire oldest_present;
  wire signed [FTD_RING_WORD_POS_W:0] write_word_wide;
  wire signed [FTD_RING_WORD_POS_W:0] oldest_word_wide;
  wire signed [FTD_RING_WORD_POS_W:0] word_diff;
  wire [FTD_RING_WORD_POS_W-1:0] word_dist;

  // Place each beat in its lanes
  assign word_done = ftd_in_llr_valid && (write_lane == LAST_PART_LANE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_lane  <= {LANE_W{1'b0}};
      write_word  <= {ADDR_W{1'b0}};
      write_pos   <= {FTD_RING_POS_W{1'b0}};
      write_index <= {FTD_RING_DELTA_W{1'b0}};
    end else if (ftd_in_llr_valid) begin
      write_lane  <= word_done ? {LANE_W{1'b0}} : write_lane + LANE_STEP;
      write_pos   <= (write_pos == LAST_POS) ? {FTD_RING_POS_W{1'b0}} : write_pos + POS_STEP;
      write_index <= ftd_in_llr_index[FTD_RING_DELTA_W-1:0] + INDEX_STEP;
      if (word_done) begin
        write_word <= (write_word == LAST_WORD) ? {ADDR_W{1'b0}} : write_word + 1'b1;
      end
    end
  end

  genvar part;
  generate
    for (part = 0; part < PARTS - 1; part = part + 1) begin : g_pack
      localparam integer PART_LANE_INT = part * LANES;
      localparam [LANE_W-1:0] PART_LANE = PART_LANE_INT[LANE_W-1:0];

      always @(posedge clk) begin
        if (ftd_in_llr_valid && (write_lane == PART_LANE)) begin
          pack[part*BEAT_W+:BEAT_W] <= ftd_in_llr_data;
        end
      end
    end
  endgenerate

  // Write the part-filled word at the end of a stream
  // The position is kept, so the next stream fills the rest of this word and
  // writes it again whole, with the flushed lanes still held in pack.
  assign tail_write = ftd_in_flush_done && (write_lane != {LANE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_held <= 1'b0;
    end else if (tail_write) begin
      tail_held <= 1'b1;
    end else if (word_done) begin
      tail_held <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tail_write) begin
      tail_pos <= write_pos;
    end
  end

  // Ring store
  // The write lands a cycle late, from a register beside each macro row. A
  // committed word is read three or more cycles after its write, so the copy
  // never sees the old word.
  ftd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(RING_WORDS_INT),
      .ADDR_WIDTH(ADDR_W),
      .WRITE_STAGE(1)
  ) u_ram (
      .clk(clk),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we(word_done || tail_write),
      .waddr(write_word),
      .wdata({ftd_in_llr_data, pack})
  );

  // Measure the start against the write index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_s1 <= 1'b0;
    end else begin
      desc_valid_s1 <= ftd_sync_desc_valid;
    end
  end

  always @(posedge clk) begin
    if (ftd_sync_desc_valid) begin
      desc_delta_s1 <= write_index - ftd_sync_desc_start[FTD_RING_DELTA_W-1:0];
      desc_pos_s1 <= write_pos;
      desc_ctx_s1 <= {
        ftd_sync_desc_time,
        ftd_sync_desc_snr,
        ftd_sync_desc_slip[FTD_DESC_SLIP_W-1:0],
        ftd_sync_desc_flags[FTD_DESC_FLAGS_W-1:0]
      };
      desc_slot_s1 <= ftd_sync_desc_slot;
    end
  end

  // Keep only what the stored fields need
  // Start and write index are within a frame of each other, the slip is
  // within 16 and flags past the fifth are 0.
  assign unused_desc_bits = {
    ftd_in_llr_index[FTD_SYMIDX_W-1:FTD_RING_DELTA_W],
    ftd_sync_desc_start[FTD_SYMIDX_W-1:FTD_RING_DELTA_W],
    ftd_sync_desc_slip[FTD_SLIP_W-1:FTD_DESC_SLIP_W],
    ftd_sync_desc_flags[FTD_FLAGS_W-1:FTD_DESC_FLAGS_W]
  };

  // Convert the start to a ring position
  assign desc_pos_wide = {3'b000, desc_pos_s1};
  assign desc_delta_wide = {{2{desc_delta_s1[FTD_RING_DELTA_W-1]}}, desc_delta_s1};
  assign start_raw = desc_pos_wide - desc_delta_wide;

  always @(*) begin
    if (start_raw < 0) begin
      start_pos = start_raw[FTD_RING_POS_W-1:0] + LAP;
    end else if (start_raw >= LAP_WIDE) begin
      start_pos = start_raw[FTD_RING_POS_W-1:0] - LAP;
    end else begin
      start_pos = start_raw[FTD_RING_POS_W-1:0];
    end
  end

  // Hold the entry until the queue takes it
  // A full queue drops its head in the same cycle, so the entry waits at
  // most one cycle, far less than the shortest frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else if (desc_valid_s1) begin
      push_valid <= 1'b1;
    end else if (push_ready) begin
      push_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (desc_valid_s1) begin
      push_entry <= {desc_slot_s1, start_pos, desc_ctx_s1};
    end
  end

  // Waiting frames in sequence order
  ftd_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FTD_DESC_DEPTH),
      .COUNT_WIDTH(FTD_DESC_COUNT_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(push_ready),
      .in_data(push_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data(head_entry),
      .count(queue_count)
  );

  assign head_start = head_entry[START_LSB+:FTD_RING_POS_W];
  assign ftd_ring_head_slot = head_entry[ENTRY_W-1];
  assign ftd_ring_head_time = head_entry[TIME_LSB+:FTD_TIME_W];
  assign ftd_ring_head_snr = head_entry[SNR_LSB+:FTD_SNR_W];
  assign ftd_ring_head_slip = {
    {(FTD_SLIP_W - FTD_DESC_SLIP_W) {head_entry[SLIP_LSB+FTD_DESC_SLIP_W-1]}},
    head_entry[SLIP_LSB+:FTD_DESC_SLIP_W]
  };
  assign ftd_ring_head_flags = {
    {(FTD_FLAGS_W - FTD_DESC_FLAGS_W) {1'b0}}, head_entry[0+:FTD_DESC_FLAGS_W]
  };

  // Sample the head start
  // The head status is two cycles behind the queue, so it is trusted only
  // when the head has not changed in between.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_present_s1 <= 1'b0;
      head_ok_s1 <= 1'b0;
      head_ok_s2 <= 1'b0;
    end else begin
      head_present_s1 <= head_valid;
      head_ok_s1 <= head_valid && !pop;
      head_ok_s2 <= head_ok_s1 && !pop;
    end
  end

  always @(posedge clk) begin
    head_start_s1 <= head_start;
    head_slot_s1  <= ftd_ring_head_slot;
  end

  // Measure the head against the write and commit positions
  // A flushed word commits up to its last symbol until the word fills.
  assign commit_pos = tail_held ? tail_pos : {write_pos[FTD_RING_POS_W-1:LANE_W], {LANE_W{1'b0}}};
  assign write_wide = {1'b0, write_pos};
  assign commit_wide = {1'b0, commit_pos};
  assign head_wide = {1'b0, head_start_s1};
  assign write_diff = write_wide - head_wide;
  assign commit_diff = commit_wide - head_wide;
  assign write_dist = (write_diff < 0) ? write_diff[FTD_RING_POS_W-1:0] + LAP :
      write_diff[FTD_RING_POS_W-1:0];
  assign commit_dist = (commit_diff < 0) ? commit_diff[FTD_RING_POS_W-1:0] + LAP :
      commit_diff[FTD_RING_POS_W-1:0];
  assign head_cw_len_s1 = ftd_csr_cw_len[head_slot_s1*FTD_CW_W+:FTD_CW_W];
  assign cw_len_pos = {{(FTD_RING_POS_W - FTD_CW_W) {1'b0}}, head_cw_len_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_s2 <= 1'b0;
      head_guard_s2 <= 1'b0;
    end else begin
      head_ready_s2 <= (commit_dist < AHEAD_DIST) && (commit_dist >= cw_len_pos);
      head_guard_s2 <= (write_dist < AHEAD_DIST) && (write_dist >= GUARD_DIST);
    end
  end

  // Drop or hand out the head
  assign ftd_ring_head_ready = head_ok_s2 && head_ready_s2 && !head_guard_s2 && !copy_busy;
  assign guard_drop = head_ok_s2 && head_guard_s2;
  assign full_drop = push_valid && !push_ready && !guard_drop && !ftd_ctl_assign;
  assign drop = guard_drop || full_drop;
  assign pop = drop || ftd_ctl_assign;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_ring_drop_valid <= 1'b0;
    end else begin
      ftd_ring_drop_valid <= drop;
    end
  end

  always @(posedge clk) begin
    if (drop) begin
      ftd_ring_drop_time <= ftd_ring_head_time;
      ftd_ring_drop_slot <= ftd_ring_head_slot;
    end
  end

  // Start the copy at the head word, with the length of its slot
  assign head_cw_len = ftd_csr_cw_len[ftd_ring_head_slot*FTD_CW_W+:FTD_CW_W];
  assign head_word_pos = head_start[FTD_RING_POS_W-1:LANE_W];
  assign head_word = (head_word_pos >= RING_WORDS) ? head_word_pos[ADDR_W-1:0] - RING_WORDS_ADDR :
      head_word_pos[ADDR_W-1:0];

  // Keep the copied frame's start for the fill
  always @(posedge clk) begin
    if (ftd_ctl_assign) begin
      copy_word_pos <= head_start[FTD_RING_POS_W-1:FTD_RING_LANE_W];
    end
  end

  ftd_ring_copy #(
      .ENGINES(ENGINES),
      .RADIX  (RADIX),
      .WORDS  (RING_WORDS_INT)
  ) u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .start(ftd_ctl_assign),
      .start_len(head_cw_len),
      .start_word(head_word),
      .start_lane(head_start[LANE_W-1:0]),
      .start_invert(head_entry[FTD_FLAG_INVERTED]),
      .start_engine(ftd_ctl_assign_engine),
      .busy(copy_busy),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ftd_ring_copy_valid(ftd_ring_copy_valid),
      .ftd_ring_copy_data(ftd_ring_copy_data),
      .ftd_ring_copy_first(ftd_ring_copy_first),
      .ftd_ring_copy_last(ftd_ring_copy_last),
      .ftd_ring_copy_engine(ftd_ring_copy_engine)
  );

  // Measure the fill from the oldest frame
  // A frame counts from the cycle after its descriptor arrives, so the entry
  // stays in view until the sampled head catches up with the queue. The fill
  // counts eight-symbol units at either radix, so the budget thresholds keep
  // their meaning at radix-4.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_recent <= 1'b0;
    end else begin
      push_recent <= push_valid && push_ready;
    end
  end

  assign oldest_present = copy_busy || head_present_s1 || push_valid || push_recent;
  assign oldest_word_pos = copy_busy ? copy_word_pos :
      head_present_s1 ? head_start_s1[FTD_RING_POS_W-1:FTD_RING_LANE_W] :
      push_entry[START_LSB+FTD_RING_LANE_W+:FTD_RING_WORD_POS_W];
  assign write_word_wide = {1'b0, write_pos[FTD_RING_POS_W-1:FTD_RING_LANE_W]};
  assign oldest_word_wide = {1'b0, oldest_word_pos};
  assign word_diff = write_word_wide - oldest_word_wide;
  assign word_dist = (word_diff < 0) ? word_diff[FTD_RING_WORD_POS_W-1:0] + WORD_LAP :
      word_diff[FTD_RING_WORD_POS_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_ring_fill <= {FTD_FILL_W{1'b0}};
    end else if (!oldest_present || (word_dist >= WORD_AHEAD_DIST)) begin
      ftd_ring_fill <= {FTD_FILL_W{1'b0}};
    end else if (word_dist > FILL_MAX) begin
      ftd_ring_fill <= {FTD_FILL_W{1'b1}};
    end else begin
      ftd_ring_fill <= word_dist[FTD_FILL_W-1:0];
    end
  end

  assign ftd_ring_idle = (queue_count == {FTD_DESC_COUNT_W{1'b0}}) && !push_valid && !desc_valid_s1 && !copy_busy && !ftd_ring_drop_valid;

endmodule
