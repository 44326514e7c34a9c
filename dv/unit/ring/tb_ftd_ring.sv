// Ring and scheduler testbench

module tb_ftd_ring;

  parameter int ENGINES = 4;
  parameter int LANES = 2;
  parameter int RADIX = 2;

  localparam int WORD = (RADIX == 4) ? 16 : 8;
  localparam int FILL_UNIT = 8;
  localparam int RING_SYMBOLS = 109520;
  localparam int GUARD_DIST = RING_SYMBOLS - 512;
  localparam int QUEUE_DEPTH = 32;
  localparam int HIST_BITS = 18;
  localparam int HIST_SIZE = 1 << HIST_BITS;
  localparam int LAG = 8;
  localparam int LAG_SIZE = 16;
  localparam int ASSIGN_WAIT = 12;
  localparam longint DROP_WAIT = 12;
  localparam longint FULL_WAIT = 6;
  localparam longint FILL_MAX = 16383;
  localparam longint WATCHDOG_CYCLES = 3_400_000;
  localparam int CAP_NONE = 32;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle = 0;
  longint reset_cycle = 0;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // Stimulus into the ring
  logic llr_valid;
  logic flush_done;
  logic [LANES*6-1:0] llr_data;
  logic [31:0] llr_index;
  logic desc_valid;
  logic [31:0] desc_start;
  logic [31:0] desc_seq;
  logic [63:0] desc_time;
  logic [15:0] desc_snr;
  logic [7:0] desc_slip;
  logic [7:0] desc_flags;
  logic desc_slot;
  logic [15:0] slot_len[2];
  logic [5:0] slot_iter_max[2];
  logic [31:0] cw_lens;
  logic [11:0] iter_maxes;
  logic [79:0] budget;
  logic [ENGINES-1:0] eng_free;
  logic [ENGINES-1:0] eng_next_bank;

  // Ring and scheduler outputs
  logic head_ready;
  logic [63:0] head_time;
  logic [15:0] head_snr;
  logic [7:0] head_slip;
  logic [7:0] head_flags;
  logic head_slot;
  logic assign_pulse;
  logic [ENGINES-1:0] assign_engine;
  logic drop_valid;
  logic [63:0] drop_time;
  logic drop_slot;
  logic copy_valid;
  logic [WORD*6-1:0] copy_data;
  logic copy_first;
  logic copy_last;
  logic [ENGINES-1:0] copy_engine;
  logic [13:0] ring_fill;
  logic ring_idle;
  logic [5:0] bound;
  logic job_slot;
  logic [5:0] cap;
  logic cap_active;
  logic ctx_valid;
  logic [ENGINES-1:0] ctx_engine;
  logic ctx_bank;
  logic [63:0] ctx_time;
  logic [15:0] ctx_snr;
  logic [7:0] ctx_slip;
  logic [7:0] ctx_flags;
  logic ctx_slot;

  assign cw_lens = {slot_len[1], slot_len[0]};
  assign iter_maxes = {slot_iter_max[1], slot_iter_max[0]};

  ftd_ring #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .RADIX  (RADIX)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_llr_valid(llr_valid),
      .ftd_in_llr_data(llr_data),
      .ftd_in_llr_index(llr_index),
      .ftd_in_flush_done(flush_done),
      .ftd_sync_desc_valid(desc_valid),
      .ftd_sync_desc_start(desc_start),
      .ftd_sync_desc_time(desc_time),
      .ftd_sync_desc_snr(desc_snr),
      .ftd_sync_desc_slip(desc_slip),
      .ftd_sync_desc_flags(desc_flags),
      .ftd_sync_desc_slot(desc_slot),
      .ftd_csr_cw_len(cw_lens),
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

  ftd_ctl_sched #(
      .ENGINES(ENGINES)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_iter_max(iter_maxes),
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

  ftd_plumb_sva #(
      .ENGINES(ENGINES),
      .LANES(LANES),
      .RING_LANES(WORD),
      .RING_CHECKS(1'b1),
      .OUT_CHECKS(1'b0)
  ) u_plumb_sva (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_llr_valid(llr_valid),
      .ftd_in_flush_done(flush_done),
      .ftd_in_llr_index(llr_index),
      .ftd_sync_desc_valid(desc_valid),
      .ftd_sync_desc_start(desc_start),
      .ftd_sync_desc_seq(desc_seq),
      .ftd_sync_desc_time(desc_time),
      .ftd_sync_desc_slip(desc_slip),
      .ftd_sync_desc_flags(desc_flags),
      .ftd_sync_desc_slot(desc_slot),
      .ftd_csr_cw_len(cw_lens),
      .ftd_csr_n({14'd256, 14'd256}),
      .ftd_csr_iter_max(iter_maxes),
      .ftd_eng_free(eng_free),
      .ftd_ctl_assign(assign_pulse),
      .ftd_ctl_assign_engine(assign_engine),
      .ftd_ctl_bound(bound),
      .ftd_ctl_slot(job_slot),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(ctx_engine),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_slot(ctx_slot),
      .ftd_ring_head_time(head_time),
      .ftd_ring_head_slot(head_slot),
      .ftd_ring_drop_valid(drop_valid),
      .ftd_ring_drop_slot(drop_slot),
      .ftd_ring_copy_valid(copy_valid),
      .ftd_ring_copy_first(copy_first),
      .ftd_ring_copy_last(copy_last),
      .ftd_ring_copy_engine(copy_engine),
      .ftd_ring_idle(ring_idle),
      .ring_stage_valid(u_ring.desc_valid_s1),
      .ring_push_valid(u_ring.push_valid),
      .ring_push_ready(u_ring.push_ready),
      .ring_head_valid(u_ring.head_valid),
      .ring_queue_count(u_ring.queue_count),
      .ring_pop(u_ring.pop),
      .ftd_eng_done('0),
      .ftd_eng_done_bank('0),
      .ftd_eng_done_slot('0),
      .ftd_out_release('0),
      .ftd_out_release_bank('0),
      .m_axis_tvalid(1'b0),
      .m_axis_tready(1'b0),
      .m_axis_tdata('0),
      .m_axis_tlast(1'b0),
      .ftd_out_idle(1'b1),
      .out_token_push(1'b0),
      .out_token_ready(1'b1),
      .out_run_push(1'b0),
      .out_run_ready(1'b1),
      .out_run_pop(1'b0),
      .out_run_valid(1'b0),
      .out_egress_push(1'b0),
      .out_egress_ready(1'b1),
      .out_slot_ctx_valid('0),
      .out_slot_done('0)
  );

  // Random numbers independent of the simulator
  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;
  `include "tb_random.svh"

  // Phase settings
  int input_percent;
  int pause_percent;
  int pause_min;
  int pause_max;
  int late_percent;
  int gap_min;
  int gap_max;
  int lead_min;
  int lead_max;
  int decode_min;
  int decode_max;
  bit hold_engines;
  bit issue_enable;
  bit sweep;
  bit issue_at_copy_end;
  int unsigned copy_end_issues;
  int unsigned sweep_count;
  bit reset_model;
  int slot_percent;
  bit slot_alternate;

  // Symbols sent, by index. The index on the ports is written + index_base.
  logic [5:0] hist[HIST_SIZE];
  int unsigned index_base = 0;
  int unsigned written;
  int unsigned written_at[LAG_SIZE];
  int unsigned commit_at[LAG_SIZE];
  int unsigned pause_left;
  bit late_pause_done;

  // End of stream: the input stops at stop_at, and a flush commits the
  // part-filled word up to its last symbol until the word fills
  bit stop_armed;
  bit stopped;
  int unsigned stop_at;
  int unsigned flush_point;
  bit flush_open;

  // Frames accepted, by sequence number
  int unsigned f_start[$];
  int unsigned f_len[$];
  logic [63:0] f_time[$];
  logic [15:0] f_snr[$];
  logic [7:0] f_slip[$];
  logic [7:0] f_flags[$];
  bit f_slot[$];
  int unsigned f_issue_written[$];
  longint f_issue_cycle[$];
  int unsigned issued;
  int unsigned popped;
  int unsigned next_start;
  bit next_slot;
  int plan_lead;
  int unsigned last_issue_written;
  longint head_since;

  // Copy in progress
  bit copy_active;
  int unsigned copy_seq;
  int unsigned copy_beat;
  int copy_target;
  int unsigned ctx_seq;
  bit ctx_pending;
  int ctx_expect_engine;
  bit ctx_expect_bank;
  logic [63:0] bound_masks[$];
  longint full_issue_cycle;
  bit full_pending;
  longint full_deadline;
  int unsigned ready_wait;

  // Budget model lag lines
  int fill_model_at[LAG_SIZE];
  int fill_candidates[$];
  int unsigned fill_seen_cycles;
  int unsigned cap_seen_cycles;

  // Stub engines
  int decode_left[ENGINES];
  int free_drop_left[ENGINES];
  bit engine_busy[ENGINES];
  bit receiving[ENGINES];
  bit late_after;

  // Results
  int unsigned errors = 0;
  int unsigned offsets_seen[WORD][2];
  int unsigned late_ready;
  int unsigned late_commit;
  int unsigned guard_drops;
  int unsigned full_drops;
  int unsigned copies;
  int unsigned beats_checked;
  logic [63:0] bounds_seen;
  int unsigned resets_done;
  int unsigned ring_laps;
  int unsigned flushes;
  int unsigned flush_ready;
  int unsigned flush_mid_word;
  int unsigned slot_copies[2];
  int unsigned slot_drops[2];

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Signed distance between two symbol counts
  function automatic int since(input int unsigned later, input int unsigned earlier);
    return int'(later - earlier);
  endfunction

  // LLR as a signed number for messages
  function automatic int lane_signed(input logic [5:0] value);
    return int'(signed'(value));
  endfunction

  // Cap from the budget table for a fill
  function automatic int cap_for(input int fill);
    int result;
    bit hit;
    result = CAP_NONE;
    hit = 1'b0;
    for (int entry = 0; entry < 4; entry++) begin
      int entry_cap;
      int entry_threshold;
      entry_cap = int'(budget[20*entry+14+:6]);
      entry_threshold = int'(budget[20*entry+:14]);
      if ((entry_cap != 0) && (entry_threshold <= fill) && (!hit || (entry_cap < result))) begin
        result = entry_cap;
        hit = 1'b1;
      end
    end
    return result;
  endfunction

  // Fill units from a frame start to the write position
  function automatic int fill_for(input int unsigned start);
    longint words;
    words = longint'(written) / longint'(FILL_UNIT) - longint'(start) / longint'(FILL_UNIT);
    if (words < 0) begin
      return 0;
    end
    if (words > FILL_MAX) begin
      return int'(FILL_MAX);
    end
    return int'(words);
  endfunction

  // Symbols the ring may hand out: whole words, or up to a flushed symbol
  function automatic int unsigned model_commit();
    if (flush_open && ((written / WORD) == (flush_point / WORD))) begin
      return flush_point;
    end
    return written & ~32'(WORD - 1);
  endfunction

  // Fill of the oldest frame waiting or being copied
  function automatic int model_fill();
    if (copy_active) begin
      return fill_for(f_start[copy_seq]);
    end
    if (popped < issued) begin
      return fill_for(f_start[popped]);
    end
    return 0;
  endfunction

  // The ring may see a new oldest frame a few cycles before the model does,
  // and a frame in its intake counts from the cycle after it arrives
  function automatic void collect_fills(input int lags);
    int unsigned oldest;
    bit present;
    present = copy_active || (popped < issued);
    oldest  = copy_active ? f_start[copy_seq] : (popped < issued) ? f_start[popped] : 0;
    fill_candidates.delete();
    if (!copy_active && (popped < issued) && (cycle - f_issue_cycle[popped] <= 2)) begin
      fill_candidates.push_back(0);
    end
    for (int lag = 0; lag <= lags; lag++) begin
      int unsigned then;
      then = written_at[(int'(cycle)-lag)&(LAG_SIZE-1)];
      fill_candidates.push_back(fill_model_at[(int'(cycle)-lag)&(LAG_SIZE-1)]);
      if (present && (since(then, oldest) >= 0)) begin
        fill_candidates.push_back(int'(then / FILL_UNIT - oldest / FILL_UNIT));
      end
    end
  endfunction

  function automatic bit fill_in_window(input int value);
    collect_fills(LAG);
    foreach (fill_candidates[index]) begin
      if (fill_candidates[index] == value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Whether any entry applies at a fill
  function automatic bit cap_hit_for(input int fill);
    for (int entry = 0; entry < 4; entry++) begin
      if ((budget[20*entry+14+:6] != 6'd0) && (int'(budget[20*entry+:14]) <= fill)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit cap_in_window(input int value, input bit active);
    collect_fills(LAG + 2);
    foreach (fill_candidates[index]) begin
      if ((cap_for(
              fill_candidates[index]
          ) == value) && (cap_hit_for(
              fill_candidates[index]
          ) == active)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Bounds the budget table allows near this cycle for a frame of a slot
  function automatic logic [63:0] bound_window(input bit slot);
    logic [63:0] mask;
    int maximum;
    mask = '0;
    maximum = int'(slot_iter_max[slot]);
    collect_fills(LAG + 2);
    foreach (fill_candidates[index]) begin
      int limit;
      limit = cap_for(fill_candidates[index]);
      mask[(limit<maximum)?limit : maximum] = 1'b1;
    end
    return mask;
  endfunction

  // Expected LLR of a copy lane
  function automatic logic [5:0] expected_lane(input int unsigned seq, input int unsigned beat,
                                               input int lane);
    int unsigned offset;
    logic [5:0] value;
    offset = WORD * beat + 32'(lane);
    if (offset >= f_len[seq]) begin
      return 6'd0;
    end
    value = hist[(f_start[seq]+offset)&(HIST_SIZE-1)];
    return f_flags[seq][0] ? -value : value;
  endfunction

  // Clear the model after a reset
  task automatic clear_model();
    written = 0;
    issued  = 0;
    popped  = 0;
    f_start.delete();
    f_len.delete();
    f_time.delete();
    f_snr.delete();
    f_slip.delete();
    f_flags.delete();
    f_slot.delete();
    f_issue_written.delete();
    f_issue_cycle.delete();
    bound_masks.delete();
    copy_active = 1'b0;
    ctx_pending = 1'b0;
    full_pending = 1'b0;
    ready_wait = 0;
    pause_left = 0;
    head_since = cycle;
    next_start = 32'(rand_range(20, 200));
    next_slot = 1'b0;
    plan_lead = rand_range(lead_min, lead_max);
    late_pause_done = 1'b0;
    last_issue_written = 0;
    for (int lag = 0; lag < LAG_SIZE; lag++) begin
      written_at[lag] = 0;
      commit_at[lag] = 0;
      fill_model_at[lag] = 0;
    end
    stop_armed = 1'b0;
    stopped = 1'b0;
    flush_open = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      decode_left[engine] = 0;
      free_drop_left[engine] = 0;
      engine_busy[engine] = 1'b0;
      receiving[engine] = 1'b0;
    end
  endtask

  // Check one copy beat against the symbols sent
  task automatic check_beat();
    int unsigned beats;
    logic [5:0] lane_value;
    if (!copy_active) begin
      fail("copy beat with no frame assigned");
      return;
    end
    beats = (f_len[copy_seq] + WORD - 1) / WORD;
    if (copy_engine != (ENGINES'(1) << copy_target)) begin
      fail($sformatf(
           "frame %0d copied to engines %b, assigned to %0d", copy_seq, copy_engine, copy_target));
    end
    if (copy_first != (copy_beat == 0)) begin
      fail($sformatf("frame %0d beat %0d first flag %0b", copy_seq, copy_beat, copy_first));
    end
    if (copy_last != (copy_beat == beats - 1)) begin
      fail($sformatf(
           "frame %0d beat %0d of %0d last flag %0b", copy_seq, copy_beat, beats, copy_last));
    end
    for (int lane = 0; lane < WORD; lane++) begin
      lane_value = expected_lane(copy_seq, copy_beat, lane);
      if (copy_data[6*lane+:6] !== lane_value) begin
        int got;
        int expected;
        got = lane_signed(copy_data[6*lane+:6]);
        expected = lane_signed(lane_value);
        fail($sformatf(
             "frame %0d (start %0d, invert %0b) beat %0d lane %0d: got %0d, expected %0d",
             copy_seq,
             f_start[copy_seq],
             f_flags[copy_seq][0],
             copy_beat,
             lane,
             got,
             expected
             ));
      end
    end
    if (copy_first) begin
      if (job_slot !== f_slot[copy_seq]) begin
        fail($sformatf(
             "frame %0d job in slot %0b, accepted in slot %0b", copy_seq, job_slot, f_slot[copy_seq]
             ));
      end
      slot_copies[f_slot[copy_seq]]++;
      bounds_seen[bound] = 1'b1;
      if (!bound_masks[0][bound]) begin
        fail($sformatf(
             "frame %0d (slot %0b) bound %0d, the budget table allows %b near its assignment",
             copy_seq,
             f_slot[copy_seq],
             bound,
             bound_masks[0]
             ));
      end
      void'(bound_masks.pop_front());
      receiving[copy_target] = 1'b1;
    end
    beats_checked++;
    copy_beat++;
    if (copy_last) begin
      copy_active = 1'b0;
      copies++;
      receiving[copy_target]   = 1'b0;
      decode_left[copy_target] = rand_range(decode_min, decode_max);
    end
  endtask

  // Per-cycle model, checks and stimulus
  initial begin
    forever begin
      @(posedge clk);
      model_step();
    end
  end

  task automatic model_step();
    bit head_committed;
    bit head_safe;
    bit issue_due;
    bit copy_end_due;
    cycle = cycle + 1;
    if (!rst_n) begin
      reset_cycle = cycle;
      llr_valid <= 1'b0;
      flush_done <= 1'b0;
      desc_valid <= 1'b0;
      eng_free <= '1;
      eng_next_bank <= '0;
      llr_index <= '0;
      if (reset_model) begin
        clear_model();
      end
    end else begin

      // Count symbols the ring has taken
      if (llr_valid) begin
        written = written + LANES;
        if (written % RING_SYMBOLS < LANES) begin
          ring_laps++;
        end
      end
      written_at[int'(cycle)&(LAG_SIZE-1)] = written;
      if (flush_done) begin
        flush_point = written;
        flush_open  = 1'b1;
        flushes++;
        if (written % WORD != 0) begin
          flush_mid_word++;
        end
      end
      commit_at[int'(cycle)&(LAG_SIZE-1)] = model_commit();
      if (desc_valid) begin
        issued++;
      end
      fill_model_at[int'(cycle)&(LAG_SIZE-1)] = model_fill();

      // Drops report the pop of the cycle before
      if (drop_valid) begin
        int unsigned age;
        age = written_at[(int'(cycle)-1)&(LAG_SIZE-1)] - f_start[popped];
        if (popped >= issued) begin
          fail("drop with no frame waiting");
        end else begin
          if (drop_time !== f_time[popped]) begin
            fail($sformatf(
                 "drop of frame %0d carries time %h, expected %h", popped, drop_time, f_time[popped]
                 ));
          end
          if (drop_slot !== f_slot[popped]) begin
            fail($sformatf(
                 "drop of frame %0d in slot %0b, accepted in slot %0b",
                 popped,
                 drop_slot,
                 f_slot[popped]
                 ));
          end
          slot_drops[f_slot[popped]]++;
          if (int'(age) >= GUARD_DIST) begin
            guard_drops++;
          end else if (cycle - full_issue_cycle <= FULL_WAIT) begin
            full_drops++;
            full_pending = 1'b0;
          end else begin
            fail($sformatf("frame %0d dropped at age %0d with the queue not full", popped, age));
          end
          popped++;
          head_since = cycle;
        end
      end

      // The context follows the assignment by one cycle
      if (ctx_valid) begin
        if (!ctx_pending) begin
          fail("context without an assignment");
        end else begin
          if (ctx_engine != (ENGINES'(1) << ctx_expect_engine)) begin
            fail($sformatf("frame %0d context for engines %b", ctx_seq, ctx_engine));
          end
          if (ctx_bank != ctx_expect_bank) begin
            fail($sformatf("frame %0d context bank %0b", ctx_seq, ctx_bank));
          end
          if (ctx_slot !== f_slot[ctx_seq]) begin
            fail($sformatf(
                 "frame %0d context slot %0b, accepted in slot %0b",
                 ctx_seq,
                 ctx_slot,
                 f_slot[ctx_seq]
                 ));
          end
          if ((ctx_time !== f_time[ctx_seq]) || (ctx_snr !== f_snr[ctx_seq]) || (ctx_slip !== f_slip[ctx_seq]) ||
              (ctx_flags !== f_flags[ctx_seq])) begin
            fail($sformatf(
                 "frame %0d context %h %h %h %h, expected %h %h %h %h",
                 ctx_seq,
                 ctx_time,
                 ctx_snr,
                 ctx_slip,
                 ctx_flags,
                 f_time[ctx_seq],
                 f_snr[ctx_seq],
                 f_slip[ctx_seq],
                 f_flags[ctx_seq]
                 ));
          end
        end
        ctx_pending = 1'b0;
      end

      // Copy beats
      if (copy_valid) begin
        check_beat();
      end

      // Assignment pops the head in this cycle
      if (assign_pulse) begin
        int unsigned age;
        int target;
        target = -1;
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (assign_engine[engine]) begin
            target = engine;
          end
        end
        if (popped >= issued) begin
          fail("assignment with no frame waiting");
        end else begin
          age = written - f_start[popped];
          if (int'(age) < int'(f_len[popped])) begin
            fail($sformatf(
                 "frame %0d assigned before its last symbol (age %0d, length %0d)",
                 popped,
                 age,
                 f_len[popped]
                 ));
          end
          if (since(written & ~32'(WORD - 1), f_start[popped] + f_len[popped]) < 0) begin
            flush_ready++;
          end
          if (f_issue_written[popped] < f_start[popped] + f_len[popped]) begin
            late_ready++;
          end else if (f_issue_written[popped] < ((f_start[popped] + f_len[popped] + WORD - 1) & ~32'(WORD - 1))) begin
            late_commit++;
          end
          if ((target < 0) || !eng_free[target] || engine_busy[target]) begin
            fail($sformatf("frame %0d assigned to engine %0d, which is not free", popped, target));
          end
          offsets_seen[f_start[popped]%WORD][f_flags[popped][0]]++;
          copy_active = 1'b1;
          copy_seq = popped;
          copy_beat = 0;
          copy_target = target;
          ctx_pending = 1'b1;
          ctx_seq = popped;
          ctx_expect_engine = target;
          ctx_expect_bank = eng_next_bank[target];
          if (head_slot !== f_slot[popped]) begin
            fail($sformatf(
                 "frame %0d assigned from the head in slot %0b, accepted in slot %0b",
                 popped,
                 head_slot,
                 f_slot[popped]
                 ));
          end
          bound_masks.push_back(bound_window(f_slot[popped]));
          popped++;
          head_since   = cycle;
          full_pending = 1'b0;
        end
      end

      // Fill and cap follow the model within the lag
      if (!fill_in_window(int'(ring_fill))) begin
        string window;
        window = "";
        for (int lag = 0; lag <= LAG; lag++) begin
          window = {window, $sformatf(" %0d", fill_model_at[(int'(cycle)-lag)&(LAG_SIZE-1)])};
        end
        fail($sformatf(
             "fill %0d, model over the last cycles%s (copy %0b, head %0d of %0d, written %0d)",
             ring_fill,
             window,
             copy_active,
             popped,
             issued,
             written
             ));
      end else if (ring_fill != 0) begin
        fill_seen_cycles++;
      end
      if ((cycle - reset_cycle > 2) && !cap_in_window(int'(cap), cap_active)) begin
        fail($sformatf("cap %0d (active %0b) for model fill %0d", cap, cap_active, model_fill()));
      end else if (cap_active) begin
        cap_seen_cycles++;
      end

      // A queue-full drop must follow within a few cycles
      if (full_pending && (cycle > full_deadline)) begin
        fail("no drop after a frame found the queue full");
        full_pending = 1'b0;
      end

      // The head past the guard must leave soon
      if (popped < issued) begin
        int age;
        int earlier_age;
        age = since(written, f_start[popped]);
        earlier_age = since(written_at[int'(cycle-DROP_WAIT)&(LAG_SIZE-1)], f_start[popped]);
        if ((age >= GUARD_DIST) && (earlier_age >= GUARD_DIST) && (cycle - head_since > DROP_WAIT)) begin
          fail($sformatf("frame %0d past the guard for %0d cycles", popped, DROP_WAIT));
          head_since = cycle;
        end
      end

      // A ready head with a free engine must be assigned soon
      head_committed = (popped < issued) &&
          (since(commit_at[int'(cycle-4)&(LAG_SIZE-1)], f_start[popped] + f_len[popped]) >= 0);
      head_safe = (popped < issued) && (since(written, f_start[popped]) < GUARD_DIST - 64);
      if (head_committed && head_safe && !copy_active && !drop_valid && (cycle - head_since > 4)) begin
        bit any_free;
        any_free = 1'b0;
        for (int engine = 0; engine < ENGINES; engine++) begin
          any_free = any_free || (eng_free[engine] && !engine_busy[engine]);
        end
        ready_wait = any_free ? ready_wait + 1 : 0;
        if (ready_wait > ASSIGN_WAIT) begin
          fail($sformatf("frame %0d ready with a free engine for %0d cycles", popped, ready_wait));
          ready_wait = 0;
        end
      end else begin
        ready_wait = 0;
      end

      // Stub engines lower their free flag some cycles after the assignment
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (assign_pulse && assign_engine[engine]) begin
          engine_busy[engine] = 1'b1;
          free_drop_left[engine] = rand_range(0, int'((f_len[copy_seq] + WORD - 1) / WORD) + 4);
        end else if (engine_busy[engine] && eng_free[engine]) begin
          if (free_drop_left[engine] > 0) begin
            free_drop_left[engine]--;
          end else begin
            eng_free[engine] <= 1'b0;
            eng_next_bank[engine] <= ~eng_next_bank[engine];
          end
        end else if (engine_busy[engine] && !receiving[engine] && !(copy_active && copy_target == engine) &&
                     !hold_engines) begin
          if (decode_left[engine] > 0) begin
            decode_left[engine]--;
          end else begin
            eng_free[engine] <= 1'b1;
            engine_busy[engine] = 1'b0;
          end
        end
      end

      // Drive the next beat, or stop the stream and flush it
      flush_done <= 1'b0;
      if (stop_armed && (since(written, stop_at) >= 0)) begin
        stop_armed = 1'b0;
        stopped = 1'b1;
        llr_valid  <= 1'b0;
        flush_done <= 1'b1;
      end else if (stopped) begin
        llr_valid <= 1'b0;
      end else if (pause_left > 0) begin
        pause_left--;
        llr_valid <= 1'b0;
      end else if (chance(pause_percent)) begin
        pause_left = 32'(rand_range(pause_min, pause_max));
        llr_valid <= 1'b0;
      end else if (!late_pause_done && issue_enable && at_pause_point()) begin
        late_pause_done = 1'b1;
        if (chance(late_percent)) begin
          pause_left = 32'(rand_range(100, 400));
          plan_lead  = -rand_range(1, 8);
          llr_valid <= 1'b0;
        end else begin
          drive_beat();
        end
      end else if (chance(input_percent)) begin
        drive_beat();
      end else begin
        llr_valid <= 1'b0;
      end

      // Issue the next descriptor once the model says its marker is found
      desc_valid <= 1'b0;
      // Optionally issue a complete frame as a copy ends, so it is still in the intake
      issue_due = since(written, next_start + f_len_next()) >= plan_lead;
      issue_due = issue_due && (written - last_issue_written >= (f_len_next() + 32'(gap_min)) / 2);
      copy_end_due = (popped == issued) && (since(written, next_start + f_len_next()) >= 0);
      copy_end_due = copy_end_due && issue_at_copy_end && copy_valid && copy_last;
      if (issue_enable && (issue_due || copy_end_due)) begin
        if (copy_end_due) begin
          copy_end_issues++;
        end
        issue_descriptor();
      end
    end
  endtask

  // Pause just before the last symbol, or after it with its word still open
  function automatic bit at_pause_point();
    int unsigned last_end;
    last_end = next_start + f_len_next();
    if (late_after) begin
      return (written >= last_end) && (written < ((last_end + WORD - 1) & ~32'(WORD - 1)));
    end
    return (written + LANES >= last_end - 2) && (written < last_end);
  endfunction

  // Codeword length of the next frame, from its slot
  function automatic int unsigned f_len_next();
    return 32'(slot_len[next_slot]);
  endfunction

  // Drive one beat of random LLRs
  task automatic drive_beat();
    logic [LANES*6-1:0] data;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [5:0] value;
      value = 6'(rand_range(-31, 31));
      data[6*lane+:6] = value;
      hist[(written+32'(lane))&(HIST_SIZE-1)] = value;
    end
    llr_valid <= 1'b1;
    llr_data  <= data;
    llr_index <= written + index_base;
  endtask

  // Accept the next frame
  task automatic issue_descriptor();
    logic [63:0] stamp;
    logic [7:0] slip;
    int unsigned waiting;
    stamp = {rand32(), rand32()};
    slip = 8'(rand_range(-16, 16));
    waiting = issued - popped;
    f_start.push_back(next_start);
    f_len.push_back(f_len_next());
    f_slot.push_back(next_slot);
    f_time.push_back(stamp);
    f_snr.push_back(16'(rand32()));
    f_slip.push_back(slip);
    if (sweep) begin
      f_flags.push_back(8'((rand32() & 32'h1e) | ((sweep_count / WORD) % 2)));
    end else begin
      f_flags.push_back(8'(rand32() & 32'h1f));
    end
    f_issue_written.push_back(written);
    f_issue_cycle.push_back(cycle + 1);
    last_issue_written = written;
    desc_valid <= 1'b1;
    desc_start <= next_start + index_base;
    desc_seq   <= 32'(f_start.size() - 1);
    desc_time  <= stamp;
    desc_snr   <= f_snr[$];
    desc_slip  <= f_slip[$];
    desc_flags <= f_flags[$];
    desc_slot  <= next_slot;
    if (waiting >= QUEUE_DEPTH) begin
      full_issue_cycle = cycle + 1;
      full_pending = 1'b1;
      full_deadline = cycle + 1 + FULL_WAIT;
    end
    next_start = next_start + f_len_next() + 32'(rand_range(gap_min, gap_max));
    next_slot  = slot_alternate ? !next_slot : chance(slot_percent);

    // Step the start lane through every lane of a word when sweeping
    if (sweep) begin
      sweep_count++;
      next_start = (next_start & ~32'(WORD - 1)) + WORD + (sweep_count % WORD);
    end
    plan_lead = rand_range(lead_min, lead_max);
    late_pause_done = 1'b0;
    late_after = chance(50);
    if (late_after && (late_percent > 0)) begin
      plan_lead = 0;
    end
  endtask

  // Stop the input a few symbols past the end of the next frame, flush, and
  // check that every accepted frame leaves with the input still stopped.
  // Some rounds resume for less than a word and flush again.
  task automatic flush_stream(input int round);
    longint limit;
    int unsigned last_end;
    last_end = next_start + f_len_next();
    if (round % 4 == 3) begin
      stop_at = last_end + 32'(rand_range(0, WORD + 1));
    end else begin
      stop_at = last_end + 32'(rand_range(0, WORD - 1 - int'((last_end - 1) % WORD)));
    end
    stop_at = stop_at + stop_at % LANES;
    plan_lead = -rand_range(0, 40);
    stop_armed = 1'b1;
    pause_left = 0;
    pause_percent = 0;
    input_percent = 100;
    late_percent = 0;
    limit = cycle + 200000;
    while (!stopped && (cycle < limit)) begin
      @(posedge clk);
    end
    while (((popped != issued) || copy_active) && (cycle < limit)) begin
      @(posedge clk);
    end
    if (!stopped || (popped != issued) || copy_active) begin
      fail($sformatf(
           "flush %0d: %0d of %0d frames left with the input stopped", round, popped, issued));
    end
    repeat (20) @(posedge clk);
    if (round % 3 == 1) begin
      stop_at = written + LANES * 32'(rand_range(1, 3));
      stop_armed = 1'b1;
      stopped = 1'b0;
      while (!stopped && (cycle < limit)) begin
        @(posedge clk);
      end
      repeat (20) @(posedge clk);
    end
    stopped = 1'b0;
  endtask

  // Wait for every accepted frame to leave the ring
  task automatic drain(input string name);
    longint limit;
    int idle_cycles;
    issue_enable = 1'b0;
    hold_engines = 1'b0;
    decode_min = 5;
    decode_max = 40;
    input_percent = 100;
    pause_percent = 0;
    limit = cycle + 400000;
    idle_cycles = 0;
    while ((idle_cycles < 20) && (cycle < limit)) begin
      @(posedge clk);
      idle_cycles = ((popped == f_start.size()) && !copy_active && ring_idle) ? idle_cycles + 1 : 0;
    end
    if (!ring_idle || (popped != issued) || (issued != f_start.size())) begin
      fail($sformatf(
           "%s: ring not idle after draining (%0d of %0d frames left)", name, popped, issued));
    end
    $display(
        "[%0d] %s: %0d frames, %0d copies, %0d guard drops, %0d full drops, %0d late ready, %0d errors",
        cycle, name, issued, copies, guard_drops, full_drops, late_ready + late_commit, errors);
  endtask

  // Default phase settings
  task automatic traffic(input logic [15:0] length);
    slot_len[0] = length;
    slot_len[1] = length;
    slot_percent = 50;
    slot_alternate = 1'b0;
    if (since(next_start, written) < 20) begin
      next_start = written + 32'(rand_range(20, 200));
    end
    input_percent = 100;
    pause_percent = 0;
    pause_min = 20;
    pause_max = 200;
    late_percent = 0;
    gap_min = 16;
    gap_max = 80;
    lead_min = 20;
    lead_max = 200;
    decode_min = 20;
    decode_max = 300;
    hold_engines = 1'b0;
    issue_enable = 1'b1;
    sweep = 1'b0;
    issue_at_copy_end = 1'b0;
  endtask

  // Assert reset for a few cycles
  task automatic pulse_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drive_beat();
    resets_done++;
  endtask

  // Stop a hung run
  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    errors++;
    $display("FAIL tb_ftd_ring: watchdog after %0d cycles", cycle);
    $finish;
  end

  initial begin
    int unsigned seed;
    bit seen_all;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = rng_state ^ {32'h0, seed} ^ ({32'h0, seed} << 40);
    for (int index = 0; index < HIST_SIZE; index++) begin
      hist[index] = 6'd0;
    end
    $display("tb_ftd_ring: ENGINES %0d, LANES %0d, RADIX %0d, seed %0d", ENGINES, LANES, RADIX,
             seed);

    slot_iter_max[0] = 6'd8;
    slot_iter_max[1] = 6'd8;
    budget = '0;
    desc_slot = 1'b0;
    traffic(300);
    issue_enable = 1'b0;
    reset_model = 1'b1;

    // Start high so the reset below is seen as an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Every start lane, both polarities, fast engines
    $display("[%0d] phase offsets: short frames of every start lane", cycle);
    traffic(301);
    sweep = 1'b1;
    decode_min = 5;
    decode_max = 60;
    repeat (20000) @(posedge clk);
    drain("offsets");
    traffic(304);
    sweep = 1'b1;
    issue_at_copy_end = 1'b1;

    // Lead by more at radix-4, where the copy of a frame ends sooner
    lead_min = (RADIX == 4) ? 280 : 240;
    lead_max = (RADIX == 4) ? 340 : 300;
    decode_min = 5;
    decode_max = 60;
    gap_min = 1;
    gap_max = 9;
    repeat (10000) @(posedge clk);
    drain("offsets, multiple of eight");
    if (copy_end_issues < 5) begin
      fail($sformatf("only %0d frames arrived as a copy ended", copy_end_issues));
    end
    seen_all = 1'b1;
    for (int lane = 0; lane < WORD; lane++) begin
      for (int polarity = 0; polarity < 2; polarity++) begin
        seen_all = seen_all && (offsets_seen[lane][polarity] > 0);
      end
    end
    if (!seen_all) begin
      fail("not every start lane was copied with both polarities");
    end

    // Frames that become ready late because the input paused
    $display("[%0d] phase late: input paused around the last symbol", cycle);
    traffic(1203);
    late_percent = 100;
    lead_min = -60;
    lead_max = -1;
    decode_min = 5;
    decode_max = 40;
    repeat (30000) @(posedge clk);
    drain("late");
    if (late_ready < 10 / (3 - LANES)) begin
      fail($sformatf("only %0d frames were assigned after a late last symbol", late_ready));
    end
    if (late_commit < 4 / (3 - LANES)) begin
      fail($sformatf("only %0d frames waited for the word holding their last symbol", late_commit));
    end

    // Long frames past the guard while every engine is held
    $display("[%0d] phase guard: engines held, long frames", cycle);
    traffic(7997);
    hold_engines  = 1'b1;
    input_percent = 90;
    repeat (200000 / LANES) @(posedge clk);
    hold_engines = 1'b0;
    repeat (20000) @(posedge clk);
    drain("guard");
    if (guard_drops == 0) begin
      fail("no frame was dropped by the guard");
    end

    // Short frames fill the queue while every engine is held
    $display("[%0d] phase full: engines held, short frames", cycle);
    traffic(97);
    gap_min = 16;
    gap_max = 20;
    lead_min = 20;
    lead_max = 40;
    hold_engines = 1'b1;
    repeat (12000) @(posedge clk);
    hold_engines = 1'b0;
    repeat (5000) @(posedge clk);
    drain("full");
    if (full_drops == 0) begin
      fail("no frame was dropped by a full queue");
    end

    // Budget caps as the ring fills behind slow engines
    $display("[%0d] phase budget: slow engines against the budget table", cycle);
    traffic(2405);
    slot_iter_max[0] = 6'd10;
    slot_iter_max[1] = 6'd6;
    budget = {6'd0, 14'd0, 6'd2, 14'd6000, 6'd4, 14'd2500, 6'd7, 14'd600};
    decode_min = 8000 * LANES;
    decode_max = 16000 * LANES;
    pause_percent = 1;
    repeat (100000 / LANES) @(posedge clk);

    // Hold the engines until the fill passes the last threshold
    hold_engines = 1'b1;
    repeat (50000 / LANES) @(posedge clk);
    hold_engines = 1'b0;
    repeat (50000 / LANES) @(posedge clk);
    drain("budget");
    for (int value = 2; value <= 10; value++) begin
      if ((value == 2 || value == 4 || value == 6 || value == 7 || value == 10) && !bounds_seen[value]) begin
        fail($sformatf("bound %0d never seen", value));
      end
    end
    budget = '0;
    slot_iter_max[0] = 6'd8;
    slot_iter_max[1] = 6'd8;

    // Frames of two slots with their own lengths and iteration maxima
    $display("[%0d] phase slots: alternating and random slots of different lengths", cycle);
    for (int round = 0; round < 4; round++) begin
      traffic(16'(rand_range(64, 3000)));
      slot_len[1] = 16'(rand_range(64, 3000));
      slot_iter_max[0] = 6'(rand_range(1, 32));
      slot_iter_max[1] = 6'(rand_range(1, 32));
      budget = (round % 2 == 1) ? {6'd0, 14'd0, 6'd0, 14'd0, 6'd3, 14'd3000, 6'd12, 14'd400} : '0;
      slot_alternate = round < 2;
      slot_percent = 30;
      late_percent = 30;
      lead_min = -60;
      lead_max = 200;
      decode_min = 5;
      decode_max = (round % 2 == 1) ? 6000 : 300;
      repeat (40000) @(posedge clk);
      drain($sformatf(
            "slots %0d, lengths %0d and %0d, maxima %0d and %0d",
            round,
            slot_len[0],
            slot_len[1],
            slot_iter_max[0],
            slot_iter_max[1]
            ));
    end
    budget = '0;
    slot_iter_max[0] = 6'd8;
    slot_iter_max[1] = 6'd8;

    // Random traffic across several laps of the ring
    $display("[%0d] phase random: mixed pauses across ring laps", cycle);
    for (int round = 0; round < 6; round++) begin
      traffic(16'(rand_range(64, 9000)));
      input_percent = rand_range(60, 100);
      pause_percent = rand_range(0, 2);
      late_percent = 30;
      lead_min = -100;
      lead_max = 300;
      decode_min = rand_range(5, 200);
      decode_max = decode_min + rand_range(0, 4000);
      repeat (40000) @(posedge clk);
      drain($sformatf("random %0d, length %0d", round, slot_len[0]));
    end
    if (ring_laps < 3) begin
      fail($sformatf("the write position wrapped only %0d times", ring_laps));
    end

    // Streams that stop after their last frame and are flushed
    $display("[%0d] phase flush: input stopped and flushed after a frame", cycle);
    for (int round = 0; round < 24; round++) begin
      traffic(16'(rand_range(64, 1500)));
      lead_min = -40;
      lead_max = 0;
      decode_min = 5;
      decode_max = 200;
      gap_min = (round % 2 == 0) ? 1 : 16;
      gap_max = (round % 2 == 0) ? WORD - 1 : 80;
      repeat (rand_range(500, 3000)) @(posedge clk);
      flush_stream(round);
    end
    drain("flush");
    if (flush_mid_word < 12) begin
      fail($sformatf("only %0d flushes left a part-filled word", flush_mid_word));
    end
    if (flush_ready < 8) begin
      fail($sformatf("only %0d frames were made ready by a flush", flush_ready));
    end

    // Reset in mid-traffic, then a beat and a frame right after it
    $display("[%0d] phase reset: reset under traffic", cycle);
    traffic(500);
    repeat (3000) @(posedge clk);
    pulse_reset();
    traffic(500);
    repeat (8000) @(posedge clk);
    drain("reset");

    // Symbol index near its wrap. The testbench drives the index, so it is
    // preloaded by starting the index base at 2^32 minus the middle of the
    // first frame after a reset, rounded to a ring word. The checker's own
    // symbol count is preloaded to the same value by a hierarchical
    // assignment, once, as the reset ends.
    $display("[%0d] phase wrap: symbol index wraps inside a frame", cycle);
    traffic(1203);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    index_base = 32'(-int'((next_start + f_len_next() / 2) & ~32'(WORD - 1)));
    @(negedge clk);
    rst_n = 1'b1;
    // verilator lint_off MULTIDRIVEN
    u_plumb_sva.written = index_base;
    // verilator lint_on MULTIDRIVEN
    drive_beat();
    resets_done++;
    $display("[%0d] wrap: index base %h, first frame at written %0d", cycle, index_base,
             next_start);
    repeat (20000) @(posedge clk);
    drain("wrap");
    if (issued < 10) begin
      fail($sformatf("only %0d frames were issued around the wrap", issued));
    end

    $display(
        "tb_ftd_ring: %0d beats checked, %0d copies, %0d guard drops, %0d full drops, %0d late ready, %0d laps, %0d flushes",
        beats_checked, copies, guard_drops, full_drops, late_ready + late_commit, ring_laps,
        flushes);
    $display("tb_ftd_ring: slot 0 %0d copies, %0d drops; slot 1 %0d copies, %0d drops",
             slot_copies[0], slot_drops[0], slot_copies[1], slot_drops[1]);
    for (int slot = 0; slot < 2; slot++) begin
      if ((slot_copies[slot] == 0) || (slot_drops[slot] == 0)) begin
        fail($sformatf("slot %0d was not both copied and dropped", slot));
      end
    end
    if (errors == 0) begin
      $display("PASS tb_ftd_ring");
    end else begin
      $display("FAIL tb_ftd_ring: %0d errors", errors);
    end
    $finish;
  end

  final begin
    if (errors != 0) begin
      $fatal(1, "tb_ftd_ring failed");
    end
  end

endmodule
