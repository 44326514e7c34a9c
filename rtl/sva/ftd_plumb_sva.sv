// Frame plumbing checker

// Either half of the checks can be switched off for a unit testbench, which
// leaves the inputs of that half unread.
/* verilator lint_off UNUSEDSIGNAL */
module ftd_plumb_sva #(
    parameter int ENGINES = 4,
    parameter int LANES = 2,
    parameter int RING_LANES = 8,
    parameter bit RING_CHECKS = 1,
    parameter bit OUT_CHECKS = 1
) (
    input logic clk,
    input logic rst_n,

    // Ring, scheduler and profile
    input logic ftd_in_llr_valid,
    input logic ftd_in_flush_done,
    input logic [31:0] ftd_in_llr_index,
    input logic ftd_sync_desc_valid,
    input logic [31:0] ftd_sync_desc_start,
    input logic [31:0] ftd_sync_desc_seq,
    input logic [63:0] ftd_sync_desc_time,
    input logic [7:0] ftd_sync_desc_slip,
    input logic [7:0] ftd_sync_desc_flags,
    input logic ftd_sync_desc_slot,
    input logic [2*16-1:0] ftd_csr_cw_len,
    input logic [2*14-1:0] ftd_csr_n,
    input logic [2*6-1:0] ftd_csr_iter_max,
    input logic [ENGINES-1:0] ftd_eng_free,
    input logic ftd_ctl_assign,
    input logic [ENGINES-1:0] ftd_ctl_assign_engine,
    input logic [5:0] ftd_ctl_bound,
    input logic ftd_ctl_slot,
    input logic ftd_ctl_ctx_valid,
    input logic [ENGINES-1:0] ftd_ctl_ctx_engine,
    input logic ftd_ctl_ctx_bank,
    input logic ftd_ctl_ctx_slot,
    input logic [63:0] ftd_ring_head_time,
    input logic ftd_ring_head_slot,
    input logic ftd_ring_drop_valid,
    input logic ftd_ring_drop_slot,
    input logic ftd_ring_copy_valid,
    input logic ftd_ring_copy_first,
    input logic ftd_ring_copy_last,
    input logic [ENGINES-1:0] ftd_ring_copy_engine,
    input logic ftd_ring_idle,

    // Ring queue internals
    input logic ring_stage_valid,
    input logic ring_push_valid,
    input logic ring_push_ready,
    input logic ring_head_valid,
    input logic [5:0] ring_queue_count,
    input logic ring_pop,

    // Output and engines
    input logic [ENGINES-1:0] ftd_eng_done,
    input logic [ENGINES-1:0] ftd_eng_done_bank,
    input logic [ENGINES-1:0] ftd_eng_done_slot,
    input logic [ENGINES-1:0] ftd_out_release,
    input logic [ENGINES-1:0] ftd_out_release_bank,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [31:0] m_axis_tdata,
    input logic m_axis_tlast,
    input logic ftd_out_idle,

    // Output queue internals
    input logic out_token_push,
    input logic out_token_ready,
    input logic out_run_push,
    input logic out_run_ready,
    input logic out_run_pop,
    input logic out_run_valid,
    input logic out_egress_push,
    input logic out_egress_ready,
    input logic [2*ENGINES-1:0] out_slot_ctx_valid,
    input logic [2*ENGINES-1:0] out_slot_done
);

  localparam int QUEUE_DEPTH = 32;
  localparam logic [31:0] LANE_MASK = RING_LANES - 1;
  localparam int RING_SYMBOLS = 109520;
  localparam int GUARD_DIST = RING_SYMBOLS - 512;
  localparam int COPY_SLACK = 64;
  localparam int AHEAD = 4096;
  localparam int DELTA_MAX = 1 << 17;
  localparam int HDR_WORDS = 6;
  localparam int REASON_TABLE = 5;
  localparam int REASON_DROPPED = 6;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ring bookkeeping
  logic [31:0] written;
  logic [63:0] accepted;
  logic [63:0] handed;
  int unsigned start_queue[$];
  logic [63:0] time_queue[$];
  bit slot_queue[$];
  logic head_slot;
  logic assigned_slot;
  logic dropped_slot;
  logic [31:0] head_start;
  logic [63:0] head_time;
  logic [31:0] flushed_at;
  logic flushed;
  logic [31:0] committed;
  logic signed [31:0] head_committed;
  logic [31:0] in_flight;
  logic head_known;
  logic signed [31:0] head_age;
  logic signed [31:0] desc_delta;
  logic signed [31:0] cw_len;
  logic signed [7:0] desc_slip;
  logic push_blocked;
  logic guard_pop;
  logic assign_onehot;
  logic copy_onehot;
  logic ctx_onehot;
  logic copying;
  logic [ENGINES-1:0] copy_engine;
  logic [ENGINES-1:0] receiving;

  // Output bookkeeping
  logic [63:0] covered;
  logic [31:0] expected_seq;
  logic [8:0] word_index;
  logic [8:0] record_words;
  logic record_is_drop;
  logic egress_beat;
  logic [32:0] egress_word;
  logic [8:0] frame_words;
  logic [13:0] record_n;
  bit handed_slots[$];
  logic handed_slot;
  logic record_slot;
  logic [1:0] bank_slot[2*ENGINES];
  logic [2*ENGINES-1:0] ctx_slots;
  logic [2*ENGINES-1:0] done_slots;
  logic [2*ENGINES-1:0] release_slots;
  logic [31:0] record_cover;
  logic [ENGINES-1:0] claimed;
  logic watch_armed;
  logic watched_drop;
  logic watched_seen;
  logic [31:0] watched;
  logic covers_watched;

  // Count symbols written and frames accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written  <= '0;
      accepted <= '0;
      handed   <= '0;
      start_queue.delete();
      time_queue.delete();
      slot_queue.delete();
    end else begin
      if (ftd_in_llr_valid) begin
        written <= ftd_in_llr_index + LANES;
      end
      if (ftd_ctl_ctx_valid || ftd_ring_drop_valid) begin
        handed <= handed + 64'd1;
      end
      if (ftd_sync_desc_valid) begin
        accepted <= accepted + 64'd1;
        start_queue.push_back(ftd_sync_desc_start);
        time_queue.push_back(ftd_sync_desc_time);
        slot_queue.push_back(ftd_sync_desc_slot);
      end
      if (RING_CHECKS && ring_pop && (start_queue.size() > 0)) begin
        void'(start_queue.pop_front());
        void'(time_queue.pop_front());
        void'(slot_queue.pop_front());
      end
    end
  end

  always_comb begin
    head_known = start_queue.size() > 0;
    head_start = head_known ? start_queue[0] : '0;
    head_time  = head_known ? time_queue[0] : '0;
    head_slot  = head_known ? slot_queue[0] : 1'b0;
    in_flight  = start_queue.size();
  end

  // Follow the symbols committed to the ring RAM
  // Words end on multiples of RING_LANES symbols. A flush commits the
  // part-filled word up to its last symbol until a later beat fills that word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed <= 1'b0;
      flushed_at <= '0;
    end else if (ftd_in_flush_done && ((written & LANE_MASK) != '0)) begin
      flushed <= 1'b1;
      flushed_at <= written;
    end else if (ftd_in_llr_valid && (((ftd_in_llr_index + LANES) & LANE_MASK) == '0)) begin
      flushed <= 1'b0;
    end
  end

  assign committed = flushed ? flushed_at : (written & ~LANE_MASK);
  assign head_committed = committed - head_start;

  assign head_age = written - head_start;
  assign desc_delta = written - ftd_sync_desc_start;
  assign cw_len = {16'd0, ftd_csr_cw_len[16*int'(head_slot)+:16]};
  assign desc_slip = ftd_sync_desc_slip;
  assign push_blocked = ring_push_valid && !ring_push_ready;
  assign guard_pop = ring_pop && !ftd_ctl_assign && !push_blocked;
  assign assign_onehot = $onehot(ftd_ctl_assign_engine);
  assign copy_onehot = $onehot(ftd_ring_copy_engine);
  assign ctx_onehot = $onehot(ftd_ctl_ctx_engine);

  // Follow the slot of the frame taken from the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned_slot <= 1'b0;
      dropped_slot  <= 1'b0;
    end else if (ring_pop) begin
      assigned_slot <= ftd_ctl_assign ? head_slot : assigned_slot;
      dropped_slot  <= ftd_ctl_assign ? dropped_slot : head_slot;
    end
  end

  // Track the copy bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copying <= 1'b0;
      copy_engine <= '0;
      receiving <= '0;
    end else begin
      receiving <= (receiving | (ftd_ctl_assign ? ftd_ctl_assign_engine : '0)) &
          ~((ftd_ring_copy_valid && ftd_ring_copy_last) ? ftd_ring_copy_engine : '0);
      if (ftd_ring_copy_valid && ftd_ring_copy_first) begin
        copying <= !ftd_ring_copy_last;
        copy_engine <= ftd_ring_copy_engine;
      end else if (ftd_ring_copy_valid && ftd_ring_copy_last) begin
        copying <= 1'b0;
      end
    end
  end

  // Parse the egress stream
  assign egress_beat = m_axis_tvalid && m_axis_tready;
  assign egress_word = {m_axis_tlast, m_axis_tdata};
  assign frame_words = 9'(({18'd0, record_n} + 32'd31) >> 5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= '0;
      record_words <= 9'(HDR_WORDS);
      record_is_drop <= 1'b0;
      record_slot <= 1'b0;
      expected_seq <= '0;
      record_cover <= '0;
      covered <= '0;
    end else if (egress_beat) begin
      word_index <= m_axis_tlast ? '0 : word_index + 9'd1;
      if (word_index == 0) begin
        record_is_drop <= m_axis_tdata[31:28] == 4'd2;
        record_slot <= handed_slot;
        if ((m_axis_tdata[31:28] == 4'd1) && (m_axis_tdata[27:24] != 4'(REASON_TABLE))) begin
          record_words <= 9'(HDR_WORDS) + frame_words;
        end else begin
          record_words <= 9'(HDR_WORDS);
        end
        record_cover <= (m_axis_tdata[31:28] == 4'd2) ? 32'(m_axis_tdata[15:0]) : 32'd1;
        covered <= covered + ((m_axis_tdata[31:28] == 4'd2) ? 64'(m_axis_tdata[15:0]) : 64'd1);
      end
      if (word_index == 1) begin
        expected_seq <= expected_seq + record_cover;
      end
    end
  end

  // List the slot of every frame handed to the output, in sequence order
  // A record takes its frames off the list as its first word leaves, so the
  // list head is the slot of the record that leaves next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_slots.delete();
    end else begin
      if (egress_beat && (word_index == 0)) begin
        for (
            int frame = 0;
            frame < ((m_axis_tdata[31:28] == 4'd2) ? int'(m_axis_tdata[15:0]) : 1);
            frame++
        ) begin
          if (handed_slots.size() > 0) begin
            void'(handed_slots.pop_front());
          end
        end
      end
      if (ftd_ctl_ctx_valid) begin
        handed_slots.push_back(ftd_ctl_ctx_slot);
      end else if (ftd_ring_drop_valid) begin
        handed_slots.push_back(1'b0);
      end
    end
  end

  always_comb begin
    handed_slot = (handed_slots.size() > 0) ? handed_slots[0] : 1'b0;
    record_n = ftd_csr_n[14*int'(handed_slot)+:14];
  end

  // Note the slot of the frame each bank holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2 * ENGINES; bank++) begin
        bank_slot[bank] <= 2'b00;
      end
    end else begin
      for (int bank = 0; bank < 2 * ENGINES; bank++) begin
        if (ctx_slots[bank]) begin
          bank_slot[bank] <= {1'b1, ftd_ctl_ctx_slot};
        end
      end
    end
  end

  // Watch one sequence number at a time
  // The formal proof picks the number freely; here the next frame handed over
  // after the last watched number has left is taken.
  assign covers_watched = egress_beat && (word_index == 1) && ((watched - m_axis_tdata) < record_cover);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
      watched_drop <= 1'b0;
      watched_seen <= 1'b0;
      watched <= '0;
    end else if (!watch_armed || (watched_seen && ftd_out_idle)) begin
      watch_armed <= ftd_ctl_ctx_valid || ftd_ring_drop_valid;
      watched_drop <= ftd_ring_drop_valid;
      watched_seen <= 1'b0;
      watched <= handed[31:0];
    end else if (covers_watched) begin
      watched_seen <= 1'b1;
    end
  end

  // Track engines claimed by the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed <= '0;
    end else begin
      claimed <= (claimed & ftd_eng_free) | (ftd_ctl_assign ? ftd_ctl_assign_engine : '0);
    end
  end

  // Queue slots touched this cycle
  always_comb begin
    ctx_slots = '0;
    done_slots = '0;
    release_slots = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      ctx_slots[2*engine+int'(ftd_ctl_ctx_bank)] = ftd_ctl_ctx_valid && ftd_ctl_ctx_engine[engine];
      done_slots[2*engine+int'(ftd_eng_done_bank[engine])] = ftd_eng_done[engine];
      release_slots[2*engine+int'(ftd_out_release_bank[engine])] = ftd_out_release[engine];
    end
  end

  // Compare every result with the slot its bank was given
  function automatic bit done_slot_ok();
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (ftd_eng_done[engine] &&
          (bank_slot[2*engine+int'(ftd_eng_done_bank[engine])] != {1'b1, ftd_eng_done_slot[engine]})) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  generate
    if (RING_CHECKS) begin : g_ring

      // Symbols reach the ring in order, none skipped
      a_llr_index_in_order :
      assert property (ftd_in_llr_valid |-> ftd_in_llr_index == written);

      // The part-filled word is written in a cycle without a beat
      a_flush_done_alone :
      assert property (ftd_in_flush_done |-> !ftd_in_llr_valid);

      // Descriptor queue never overflows or underflows
      a_push_stage_free :
      assert property (ring_stage_valid |-> !push_blocked);

      a_pop_has_head :
      assert property (ring_pop |-> ring_head_valid && head_known);

      a_queue_conserved :
      assert property (in_flight == 32'(ring_stage_valid) + 32'(ring_push_valid) + 32'(ring_queue_count));

      a_pop_in_order :
      assert property (ring_pop |-> ftd_ring_head_time == head_time);

      // A frame keeps its slot from the descriptor to its job or drop
      a_pop_slot :
      assert property (ring_pop |-> ftd_ring_head_slot == head_slot);

      a_drop_slot :
      assert property (ftd_ring_drop_valid |-> ftd_ring_drop_slot == dropped_slot);

      a_job_slot :
      assert property (ftd_ring_copy_valid && ftd_ring_copy_first |-> ftd_ctl_slot == assigned_slot);

      a_ctx_slot :
      assert property (ftd_ctl_ctx_valid |-> ftd_ctl_ctx_slot == assigned_slot);

      a_desc_seq_in_order :
      assert property (ftd_sync_desc_valid |-> ftd_sync_desc_seq == accepted[31:0]);

      a_desc_start_near_write :
      assert property (ftd_sync_desc_valid |-> (desc_delta > -AHEAD) && (desc_delta < DELTA_MAX));

      a_desc_fields :
      assert property (ftd_sync_desc_valid |->
          (desc_slip >= -8'sd16) && (desc_slip <= 8'sd16) && (ftd_sync_desc_flags[7:5] == 3'b000));

      // A frame is copied only once ready and before it is overwritten
      a_copy_after_last_symbol :
      assert property (ftd_ctl_assign |-> head_age >= cw_len);

      a_copy_before_guard :
      assert property (ftd_ctl_assign |-> head_age <= GUARD_DIST + COPY_SLACK);

      a_guard_drop_not_early :
      assert property (guard_pop |-> head_age >= GUARD_DIST);

      a_drop_forced :
      assert property (ring_pop && !ftd_ctl_assign |->
          (head_age >= GUARD_DIST) || (ring_push_valid && (ring_queue_count == 6'(QUEUE_DEPTH))));

      a_copy_after_last_word :
      assert property (ftd_ctl_assign |-> head_committed >= cw_len);

      // Assignment goes to one free engine, one copy at a time
      a_assign_one_free_engine :
      assert property (ftd_ctl_assign |-> assign_onehot && ((ftd_ctl_assign_engine & ~ftd_eng_free) == '0));

      a_assign_not_claimed :
      assert property (ftd_ctl_assign |-> (ftd_ctl_assign_engine & claimed) == '0);

      a_assign_engine_not_receiving :
      assert property (ftd_ctl_assign |-> (ftd_ctl_assign_engine & receiving) == '0);

      a_assign_idle_bus :
      assert property (ftd_ctl_assign |-> !copying || (ftd_ring_copy_valid && ftd_ring_copy_last));

      a_copy_engine_onehot :
      assert property (ftd_ring_copy_valid |-> copy_onehot);

      a_copy_first_when_idle :
      assert property (ftd_ring_copy_valid && ftd_ring_copy_first |-> !copying);

      a_copy_continues :
      assert property (copying |->
          ftd_ring_copy_valid && !ftd_ring_copy_first && (ftd_ring_copy_engine == copy_engine));

      a_copy_flags_with_valid :
      assert property (!ftd_ring_copy_valid |-> !ftd_ring_copy_first && !ftd_ring_copy_last);

      a_bound_in_range :
      assert property (ftd_ring_copy_valid && ftd_ring_copy_first |->
          (ftd_ctl_bound >= 6'd1) && (ftd_ctl_bound <= ftd_csr_iter_max[6*int'(ftd_ctl_slot)+:6]));

      // Hand-offs to the output never collide
      a_one_handoff :
      assert property (!(ftd_ctl_ctx_valid && ftd_ring_drop_valid));

      a_ring_idle_all_handed :
      assert property (ftd_ring_idle && !ftd_sync_desc_valid |-> handed == accepted);

      a_handed_not_ahead :
      assert property (handed <= accepted);

      c_guard_drop :
      cover property (guard_pop);

      c_full_drop :
      cover property (ring_pop && push_blocked);
    end

    if (OUT_CHECKS) begin : g_out

      // Token, run and egress queues never overflow
      a_token_room :
      assert property (out_token_push |-> out_token_ready);

      a_run_room :
      assert property (out_run_push |-> out_run_ready);

      a_egress_room :
      assert property (out_egress_push |-> out_egress_ready);

      a_run_pop_has_run :
      assert property (out_run_pop |-> out_run_valid);

      // Bank contexts and results pair up
      a_ctx_into_empty_bank :
      assert property (ftd_ctl_ctx_valid |-> ctx_onehot && ((ctx_slots & out_slot_ctx_valid) == '0));

      a_done_for_held_frame :
      assert property ((done_slots & ~(out_slot_ctx_valid & ~out_slot_done)) == '0);

      a_release_after_start :
      assert property ((release_slots & out_slot_ctx_valid) == '0);

      // A result and its record keep the slot of the frame's job
      a_done_slot :
      assert property (ftd_eng_done != '0 |-> done_slot_ok());

      a_record_slot :
      assert property (egress_beat && !record_is_drop && (word_index == 5) |->
          m_axis_tdata[2] == record_slot);

      // Egress holds under backpressure
      a_egress_stable :
      assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(egress_word));

      a_egress_known :
      assert property (m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast}));

      // Records leave in sequence order with no gap or repeat
      a_record_type :
      assert property (egress_beat && (word_index == 0) |->
          ((m_axis_tdata[31:28] == 4'd1) && (m_axis_tdata[27:24] != 4'(REASON_DROPPED))) ||
          ((m_axis_tdata[31:28] == 4'd2) && (m_axis_tdata[27:24] == 4'(REASON_DROPPED)) &&
           (m_axis_tdata[23:16] == 8'd0) && (m_axis_tdata[15:0] != 16'd0)));

      a_record_seq :
      assert property (egress_beat && (word_index == 1) |-> m_axis_tdata == expected_seq);

      a_record_length :
      assert property (egress_beat |->
          m_axis_tlast == ((word_index != 0) && (word_index == record_words - 9'd1)));

      a_frame_header_n :
      assert property (egress_beat && (word_index == 0) && (m_axis_tdata[31:28] == 4'd1) |->
          m_axis_tdata[15:0] == {2'b00, record_n});

      a_drop_header_empty :
      assert property (egress_beat && record_is_drop && (word_index >= 4) && (word_index < 6) |->
          m_axis_tdata == 32'd0);

      a_frame_within_bound :
      assert property (egress_beat && !record_is_drop && (word_index == 4) |->
          m_axis_tdata[31:24] <= m_axis_tdata[23:16]);

      a_frame_word5_reserved :
      assert property (egress_beat && !record_is_drop && (word_index == 5) |->
          (m_axis_tdata[7:3] == 5'd0) && (m_axis_tdata[1:0] != 2'd3));

      // Every frame handed over leaves exactly once
      a_covered_not_ahead :
      assert property (covered <= handed + 64'(ftd_ctl_ctx_valid || ftd_ring_drop_valid));

      a_watched_once :
      assert property (covers_watched |-> watch_armed && !watched_seen && (watched_drop == record_is_drop));

      a_watched_left_at_idle :
      assert property (ftd_out_idle && !ftd_ctl_ctx_valid && !ftd_ring_drop_valid |->
          !watch_armed || watched_seen);

      a_out_idle_all_left :
      assert property (ftd_out_idle && !ftd_ctl_ctx_valid && !ftd_ring_drop_valid |-> covered == handed);

      c_drop_coalesced :
      cover property (egress_beat && (word_index == 0) && (m_axis_tdata[31:28] == 4'd2) &&
          (m_axis_tdata[15:0] > 16'd1));

      c_backpressure :
      cover property (m_axis_tvalid && !m_axis_tready);
    end
  endgenerate

endmodule
/* verilator lint_on UNUSEDSIGNAL */
