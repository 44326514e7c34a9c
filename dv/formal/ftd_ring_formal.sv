// Ring queue and readiness proof

module ftd_ring_formal #(
    parameter int INDEX_W = 20,
    parameter int RADIX   = 2
) (
    input logic clk,
    input logic rst_n,
    input logic llr_valid,
    input logic [11:0] llr_data,
    input logic [INDEX_W-1:0] llr_index,
    input logic flush_done,
    input logic desc_valid,
    input logic [INDEX_W-1:0] desc_start,
    input logic desc_slot,
    input logic [2*16-1:0] cw_len,
    input logic [2*6-1:0] iter_max,
    input logic [79:0] budget,
    input logic [1:0] eng_free,
    input logic [1:0] eng_next_bank
);

  // Indices are followed in 20 bits. The ring keeps 19 bits of them, so the
  // upper bits are held at 0 and the low bits wrap as a long run would.
  localparam int LANES = 2;
  localparam int QUEUE_DEPTH = 32;
  localparam int GUARD_DIST = 109520 - 512;
  localparam int AHEAD = 4096;
  localparam int WORD = (RADIX == 4) ? 16 : 8;
  localparam int LANE_W = $clog2(WORD);
  localparam int DELTA_MAX = 1 << 17;
  localparam int CW_MIN = 16;
  localparam int CW_MAX = 53544;
  localparam int LAP = 2 * 109520;
  localparam int LEAD = AHEAD - WORD;
  localparam int RING_POS_W = 18;
  localparam int RING_DELTA_W = 19;
  localparam int START_LSB = 64 + 16 + 6 + 5;
  localparam int TIME_LSB = 16 + 6 + 5;
  localparam int SLOT_LSB = START_LSB + RING_POS_W;
  localparam int DESC_W = SLOT_LSB + 1;

  // Descriptors are tagged with their arrival number in the time field
  logic [31:0] accepted;
  logic [31:0] handed;
  logic [63:0] desc_time;

  assign desc_time = {58'd0, accepted[5:0]};

  logic head_ready;
  logic [63:0] head_time;
  logic [15:0] head_snr;
  logic [7:0] head_slip;
  logic [7:0] head_flags;
  logic head_slot;
  logic assign_pulse;
  logic [1:0] assign_engine;
  logic drop_valid;
  logic [63:0] drop_time;
  logic drop_slot;
  logic copy_valid;
  logic [WORD*6-1:0] copy_data;
  logic copy_first;
  logic copy_last;
  logic [1:0] copy_engine;
  logic [13:0] ring_fill;
  logic ring_idle;

  ftd_ring #(
      .ENGINES(2),
      .LANES  (LANES),
      .RADIX  (RADIX)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_llr_valid(llr_valid),
      .ftd_in_llr_data(llr_data),
      .ftd_in_llr_index({{(32 - INDEX_W) {1'b0}}, llr_index}),
      .ftd_in_flush_done(flush_done),
      .ftd_sync_desc_valid(desc_valid),
      .ftd_sync_desc_start({{(32 - INDEX_W) {1'b0}}, desc_start}),
      .ftd_sync_desc_time(desc_time),
      .ftd_sync_desc_snr(16'd0),
      .ftd_sync_desc_slip(8'd0),
      .ftd_sync_desc_flags(8'd0),
      .ftd_sync_desc_slot(desc_slot),
      .ftd_csr_cw_len(cw_len),
      .ftd_ctl_assign(assign_pulse),
      .ftd_ctl_assign_engine(assign_engine),
      .ftd_ring_head_ready(head_ready),
      .ftd_ring_head_time(head_time),
      .ftd_ring_head_snr(head_snr),
      .ftd_ring_head_slip(head_slip),
      .ftd_ring_head_flags(head_flags),
      .ftd_ring_head_slot(head_slot),
      .ftd_ring_drop_valid(drop_valid),
      .ftd_ring_drop_time(drop_time),
      .ftd_ring_drop_slot(drop_slot),
      .ftd_ring_copy_valid(copy_valid),
      .ftd_ring_copy_data(copy_data),
      .ftd_ring_copy_first(copy_first),
      .ftd_ring_copy_last(copy_last),
      .ftd_ring_copy_engine(copy_engine),
      .ftd_ring_fill(ring_fill),
      .ftd_ring_idle(ring_idle)
  );

  logic [5:0] bound;
  logic job_slot;
  logic [5:0] cap;
  logic cap_active;
  logic ctx_valid;
  logic [1:0] ctx_engine;
  logic ctx_bank;
  logic [63:0] ctx_time;
  logic [15:0] ctx_snr;
  logic [7:0] ctx_slip;
  logic [7:0] ctx_flags;
  logic ctx_slot;

  ftd_ctl_sched #(
      .ENGINES(2)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_iter_max(iter_max),
      .ftd_csr_budget(budget),
      .ftd_ring_fill(ring_fill),
      .ftd_ring_head_ready(head_ready),
      .ftd_ring_head_time(head_time),
      .ftd_ring_head_snr(head_snr),
      .ftd_ring_head_slip(head_slip),
      .ftd_ring_head_flags(head_flags),
      .ftd_ring_head_slot(head_slot),
      .ftd_eng_free(eng_free),
      .ftd_eng_setup_busy('0),
      .ftd_eng_next_bank(eng_next_bank),
      .ftd_ctl_assign(assign_pulse),
      .ftd_ctl_assign_engine(assign_engine),
      .ftd_ctl_bound(bound),
      .ftd_ctl_slot(job_slot),
      .ftd_ctl_cap(cap),
      .ftd_ctl_cap_active(cap_active),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(ctx_engine),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_time(ctx_time),
      .ftd_ctl_ctx_snr(ctx_snr),
      .ftd_ctl_ctx_slip(ctx_slip),
      .ftd_ctl_ctx_flags(ctx_flags),
      .ftd_ctl_ctx_slot(ctx_slot)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Count symbols received and symbols committed to the RAM
  // A word is committed when its last lane arrives, and a flush commits the
  // part-filled word up to its last symbol.
  logic [INDEX_W-1:0] written;
  logic [INDEX_W-1:0] committed;
  logic [LANE_W-1:0] lane;
  logic desc_recent;
  logic [2*16-1:0] cw_len_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      committed <= '0;
      lane <= '0;
      desc_recent <= 1'b0;
    end else begin
      if (llr_valid) begin
        written <= llr_index + LANES;
        lane <= lane + LANE_W'(LANES);
        if (lane == LANE_W'(WORD - LANES)) begin
          committed <= llr_index + LANES;
        end
      end else if (flush_done) begin
        committed <= written;
      end
      desc_recent <= desc_valid;
    end
  end

  always @(posedge clk) begin
    if (!started) begin
      cw_len_first <= cw_len;
    end
  end

  // Keep the inputs to the interface rules
  logic signed [INDEX_W-1:0] desc_delta;

  assign desc_delta = written - desc_start;

  // A start may lead the write index by less than the ahead window minus one
  // word. A lead within the last word of the window is taken for a frame a
  // whole lap old, because readiness is measured from the word boundary.
  always @(*) begin
    if (!rst_n) begin
      assume (!llr_valid && !flush_done && !desc_valid);
    end
    if (llr_valid) begin
      assume (llr_index == written);
      assume (!flush_done);
    end
    if (desc_valid) begin
      assume ((desc_delta > WORD - AHEAD) && (desc_delta < DELTA_MAX));
      assume (!desc_recent);
    end
    for (int code = 0; code < 2; code++) begin
      assume ((cw_len[16*code+:16] >= 16'(CW_MIN)) && (cw_len[16*code+:16] <= 16'(CW_MAX)));
    end
    if (rst_n) begin
      assume (cw_len == cw_len_first);
    end
  end

  // Measure a ring distance as the ring does
  function automatic logic [RING_POS_W-1:0] ring_dist(input logic [RING_POS_W-1:0] from,
                                                      input logic [RING_POS_W-1:0] to);
    logic signed [RING_POS_W:0] diff;
    diff = $signed({1'b0, to}) - $signed({1'b0, from});
    return (diff < 0) ? diff[RING_POS_W-1:0] + RING_POS_W'(LAP) : diff[RING_POS_W-1:0];
  endfunction

  // Count frames accepted and handed on
  logic pop;
  logic [5:0] in_flight;

  assign pop = u_ring.pop;
  assign in_flight = 6'(accepted - handed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 32'd0;
      handed   <= 32'd0;
    end else begin
      if (desc_valid) begin
        accepted <= accepted + 32'd1;
      end
      if (pop) begin
        handed <= handed + 32'd1;
      end
    end
  end

  // Count symbols modulo two laps of the ring position
  // A frame's age is read from this count, so it is exact up to two laps
  // less the lead. An older frame reads younger, which can only fail a check
  // that its true age would pass.
  logic track_lap;
  logic [RING_POS_W-1:0] track_pos;
  logic [63:0] start_laps;
  logic [63:0][RING_POS_W-1:0] start_positions;
  logic [63:0] start_slots;
  logic [INDEX_W+1:0] track_span;
  logic signed [INDEX_W+1:0] start_raw;
  logic start_lap;
  logic [RING_POS_W-1:0] start_position;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_lap <= 1'b0;
      track_pos <= '0;
    end else if (llr_valid) begin
      if (track_pos == RING_POS_W'(LAP - LANES)) begin
        track_lap <= !track_lap;
        track_pos <= '0;
      end else begin
        track_pos <= track_pos + RING_POS_W'(LANES);
      end
    end
  end

  // Record the start of every frame in flight by its arrival number
  assign track_span = (INDEX_W + 2)'(track_pos) + (track_lap ? (INDEX_W + 2)'(LAP) : '0);
  assign start_raw  = $signed(track_span) - desc_delta;

  always @(*) begin
    if (start_raw < 0) begin
      {start_lap, start_position} = {1'b1, RING_POS_W'(start_raw + LAP)};
    end else if (start_raw < LAP) begin
      {start_lap, start_position} = {1'b0, RING_POS_W'(start_raw)};
    end else if (start_raw < 2 * LAP) begin
      {start_lap, start_position} = {1'b1, RING_POS_W'(start_raw - LAP)};
    end else begin
      {start_lap, start_position} = {1'b0, RING_POS_W'(start_raw - 2 * LAP)};
    end
  end

  always @(posedge clk) begin
    if (desc_valid) begin
      start_laps[accepted[5:0]] <= start_lap;
      start_positions[accepted[5:0]] <= start_position;
      start_slots[accepted[5:0]] <= desc_slot;
    end
  end

  // Measure the head frame's age
  logic [RING_POS_W-1:0] head_position;
  logic [RING_POS_W-1:0] head_dist;
  logic [RING_POS_W-1:0] head_commit_dist;
  logic head_far;
  logic [INDEX_W-1:0] head_span;
  logic signed [INDEX_W-1:0] head_age;
  logic signed [INDEX_W-1:0] head_committed;
  logic signed [INDEX_W-1:0] cw_len_wide;
  logic [INDEX_W-1:0] lag;

  assign head_position = start_positions[handed[5:0]];
  assign head_dist = ring_dist(head_position, track_pos);
  assign head_commit_dist = ring_dist(head_position, u_ring.commit_pos);
  assign head_far = track_lap ^ start_laps[handed[5:0]] ^ (track_pos < head_position);
  assign head_span = INDEX_W'(head_dist) + (head_far ? INDEX_W'(LAP) : '0);
  assign head_age = (head_span >= INDEX_W'(2 * LAP - LEAD)) ? head_span - INDEX_W'(2 * LAP) : head_span;
  assign lag = written - committed;
  assign head_committed = head_age - $signed(lag);
  assign cw_len_wide = INDEX_W'(cw_len[16*int'(start_slots[handed[5:0]])+:16]);

  // Check that frames leave once, in order, and only when allowed
  always @(*) begin
    if (rst_n) begin
      assert ((accepted - handed) <= 32'(QUEUE_DEPTH + 2));
      assert (in_flight == 6'(u_ring.desc_valid_s1) + 6'(u_ring.push_valid) + u_ring.queue_count);
      assert (!(u_ring.desc_valid_s1 && u_ring.push_valid && !u_ring.push_ready));
      if (pop) begin
        assert (u_ring.head_valid && (head_time == {58'd0, handed[5:0]}));
        assert (head_slot == start_slots[handed[5:0]]);
      end
      if (pop && !assign_pulse) begin
        assert ((head_age >= GUARD_DIST) ||
                (u_ring.push_valid && (u_ring.queue_count == 6'(QUEUE_DEPTH))));
      end
      if (assign_pulse) begin
        assert (head_committed >= cw_len_wide);
      end
    end
  end

  // A drop reports the slot of the frame it takes from the queue
  logic popped_slot;

  always @(posedge clk) begin
    if (pop) begin
      popped_slot <= start_slots[handed[5:0]];
    end
  end

  always @(*) begin
    if (rst_n && drop_valid) begin
      assert (drop_slot == popped_slot);
    end
  end

  // Tie the write and commit positions to the symbol counts
  logic [4:0] read_ptr;
  logic [5:0] queue_count;
  logic [5:0] push_tag;
  logic [5:0] stage_tag;

  assign read_ptr = u_ring.u_queue.read_ptr;
  assign queue_count = u_ring.u_queue.count_q;
  assign push_tag = handed[5:0] + queue_count;
  assign stage_tag = accepted[5:0] - 6'd1;

  always @(*) begin
    if (rst_n) begin
      assert (u_ring.write_pos == track_pos);
      assert (u_ring.write_index == written[RING_DELTA_W-1:0]);
      assert (u_ring.write_lane == lane);
      assert (written[LANE_W-1:0] == lane);
      assert (track_pos[LANE_W-1:0] == lane);
      assert (!lane[0]);
      assert (track_pos < RING_POS_W'(LAP));
      assert (lag <= INDEX_W'(lane));
      assert (u_ring.tail_held || (lag == INDEX_W'(lane)));
      assert (!u_ring.tail_held || (lane != '0));
      assert (u_ring.commit_pos == track_pos - RING_POS_W'(lag));
      assert (desc_recent == u_ring.desc_valid_s1);
    end
  end

  // Tie the queue state to the frames in flight
  always @(*) begin
    if (rst_n) begin
      assert (queue_count <= 6'(QUEUE_DEPTH));
      assert (read_ptr == handed[4:0]);
      assert (u_ring.u_queue.full_q == (queue_count == 6'(QUEUE_DEPTH)));
      assert (u_ring.u_queue.empty_q == (queue_count == 6'd0));
      assert (u_ring.u_queue.write_ptr == read_ptr + queue_count[4:0]);
      if (u_ring.push_valid) begin
        assert (u_ring.push_entry[TIME_LSB+:64] == {58'd0, push_tag});
        assert (u_ring.push_entry[START_LSB+:RING_POS_W] == start_positions[push_tag]);
        assert (u_ring.push_entry[SLOT_LSB] == start_slots[push_tag]);
        assert (start_positions[push_tag] < RING_POS_W'(LAP));
      end
      if (u_ring.desc_valid_s1) begin
        assert (u_ring.desc_ctx_s1[TIME_LSB+:64] == {58'd0, stage_tag});
        assert (u_ring.start_pos == start_positions[stage_tag]);
        assert (u_ring.desc_slot_s1 == start_slots[stage_tag]);
        assert (start_positions[stage_tag] < RING_POS_W'(LAP));
      end
    end
  end

  // Slot s holds arrival number s or s + 32, because the read pointer
  // follows the frames handed on
  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
    logic [4:0] offset;
    logic wrapped;
    logic [DESC_W-1:0] entry;

    assign offset  = 5'(slot) - read_ptr;
    assign wrapped = handed[5] ^ (5'(slot) < read_ptr);
    assign entry   = u_ring.u_queue.entries[slot];

    always @(*) begin
      if (rst_n && (6'(offset) < queue_count)) begin
        assert (entry[TIME_LSB+:64] == {58'd0, wrapped, 5'(slot)});
        assert (entry[START_LSB+:RING_POS_W] == start_positions[{wrapped, 5'(slot)}]);
        assert (entry[SLOT_LSB] == start_slots[{wrapped, 5'(slot)}]);
        assert (start_positions[{wrapped, 5'(slot)}] < RING_POS_W'(LAP));
      end
    end
  end

  // Tie the sampled head status to the head frame
  always @(*) begin
    if (rst_n) begin
      assert (!u_ring.head_ok_s1 || (u_ring.head_valid && (u_ring.head_start_s1 == u_ring.head_start)));
      assert (!u_ring.head_ok_s1 || (u_ring.head_slot_s1 == head_slot));
      assert (!u_ring.head_ok_s2 || u_ring.head_ok_s1);
      assert (!u_ring.head_ok_s1 || (u_ring.write_dist == head_dist));
      assert (!u_ring.head_ok_s1 || (u_ring.commit_dist == head_commit_dist));
      assert (!(u_ring.head_ok_s2 && u_ring.head_guard_s2) || (head_age >= GUARD_DIST));
      assert (!(u_ring.head_ok_s2 && u_ring.head_ready_s2) || (head_committed >= cw_len_wide));
    end
  end

  // Reach a whole copy and a guard drop
  always @(posedge clk) begin
    if (rst_n) begin
      cover (copy_valid && copy_last);
      cover (pop && !assign_pulse && (head_age >= GUARD_DIST));
    end
  end

endmodule
