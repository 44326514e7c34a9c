// Engine and sequencer checker

module ftd_eng_sva #(
    parameter int RADIX = 2
) (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_ring_copy_valid,
    ftd_ring_copy_first,
    ftd_ring_copy_engine,
    ftd_ctl_slot,
    ftd_seq_copy_slot,
    ftd_seq_decode_slot,
    ftd_bm_setup_busy,
    ftd_eng_done_slot,
    ftd_eng_free,
    ftd_seq_term_start,
    ftd_siso_term_done,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_seq_iter,
    ftd_seq_bound,
    ftd_llr_half_done,
    ftd_eng_table_err,
    ftd_eng_done,
    ftd_eng_done_iter,
    ftd_eng_done_bound,
    ftd_eng_done_reason,
    ftd_eng_xr_valid,
    ftd_eng_xr_addr,
    ftd_eng_xw_valid,
    ftd_llr_xw_addr,
    ftd_eng_join_valid_s1,
    ftd_eng_join_in_ready,
    ftd_bm_busy,
    ftd_bm_step_valid,
    ftd_bm_step_ready,
    ftd_bm_step_k,
    ftd_bm_step_last,
    ftd_pi_addr_valid,
    ftd_pi_addr_ready,
    ftd_pi_addr_err,
    ftd_bm_read_done,
    ftd_bm_pair_valid,
    ftd_bm_pair_ready,
    ftd_bm_pair_k,
    ftd_bm_pair_single,
    ftd_bm_pair_last,
    ftd_eng_hold,
    ftd_pi_xw_done,
    ftd_seq_pi_restart,
    ftd_seq_pi_flush
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam logic [FTD_REASON_W-1:0] REASON_TABLE = FTD_REASON_TABLE[FTD_REASON_W-1:0];
  localparam int STEPS = RADIX / 2;
  localparam int FRAMES_MAX = (RADIX == 4) ? 2 : 1;

  input logic clk;
  input logic rst_n;
  input logic [FTD_N_W-1:0] ftd_csr_n;
  input logic ftd_ring_copy_valid;
  input logic ftd_ring_copy_first;
  input logic ftd_ring_copy_engine;
  input logic ftd_ctl_slot;
  input logic ftd_seq_copy_slot;
  input logic ftd_seq_decode_slot;
  input logic [FTD_ENG_SLOTS-1:0] ftd_bm_setup_busy;
  input logic ftd_eng_done_slot;
  input logic ftd_eng_free;
  input logic ftd_seq_term_start;
  input logic ftd_siso_term_done;
  input logic ftd_seq_half_start;
  input logic ftd_seq_half_c2;
  input logic ftd_seq_half_first;
  input logic [FTD_ITER_W-1:0] ftd_seq_iter;
  input logic [FTD_ITER_W-1:0] ftd_seq_bound;
  input logic ftd_llr_half_done;
  input logic ftd_eng_table_err;
  input logic ftd_eng_done;
  input logic [FTD_ITER_W-1:0] ftd_eng_done_iter;
  input logic [FTD_ITER_W-1:0] ftd_eng_done_bound;
  input logic [FTD_REASON_W-1:0] ftd_eng_done_reason;
  input logic ftd_eng_xr_valid;
  input logic [FTD_N_W-1:0] ftd_eng_xr_addr;
  input logic [STEPS-1:0] ftd_eng_xw_valid;
  input logic [STEPS*FTD_N_W-1:0] ftd_llr_xw_addr;
  input logic ftd_eng_join_valid_s1;
  input logic ftd_eng_join_in_ready;
  input logic ftd_bm_busy;
  input logic ftd_bm_step_valid;
  input logic ftd_bm_step_ready;
  input logic [FTD_N_W-1:0] ftd_bm_step_k;
  input logic ftd_bm_step_last;
  input logic ftd_pi_addr_valid;
  input logic ftd_pi_addr_ready;
  input logic [STEPS-1:0] ftd_pi_addr_err;
  input logic ftd_bm_read_done;
  input logic ftd_bm_pair_valid;
  input logic ftd_bm_pair_ready;
  input logic [FTD_N_W-1:0] ftd_bm_pair_k;
  input logic ftd_bm_pair_single;
  input logic ftd_bm_pair_last;
  input logic ftd_eng_hold;
  input logic ftd_pi_xw_done;
  input logic ftd_seq_pi_restart;
  input logic ftd_seq_pi_flush;

  // Frame and half tracking
  // A frame is open from its first copy word until its result is handed
  // over, and active from its termination init until then. At radix-4 the
  // next frame can open while the active one is in its last half.
  logic [1:0] frames_open;
  logic active;
  logic term_running;
  logic half_running;
  logic any_half;
  logic last_c2;
  logic abandoned;
  logic read_done_seen;
  logic flush_seen;
  logic half_end;
  logic [STEPS-1:0] write_taken;
  logic [FTD_N_W:0] reads;
  logic [FTD_N_W:0] writes;
  logic read_seen[FTD_N_MAX];
  logic write_seen[FTD_N_MAX];
  logic assign_frame;
  logic [1:0] open_slots;
  logic copy_busy;

  assign assign_frame = ftd_ring_copy_valid && ftd_ring_copy_engine && ftd_ring_copy_first;
  assign half_end = (RADIX == 4) ? ftd_pi_xw_done : ftd_llr_half_done;
  assign write_taken = (RADIX == 4) ? (ftd_eng_hold ? '0 : ftd_eng_xw_valid) : ftd_eng_xw_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_open <= '0;
      active <= 1'b0;
      term_running <= 1'b0;
      half_running <= 1'b0;
      any_half <= 1'b0;
      last_c2 <= 1'b0;
      abandoned <= 1'b0;
      read_done_seen <= 1'b0;
      flush_seen <= 1'b0;
    end else begin
      frames_open <= frames_open + 2'(assign_frame) - 2'(ftd_eng_done);
      if (ftd_seq_term_start) begin
        active <= 1'b1;
        any_half <= 1'b0;
        abandoned <= 1'b0;
      end
      if (ftd_eng_done) active <= 1'b0;
      if (ftd_seq_term_start) term_running <= 1'b1;
      if (ftd_siso_term_done) term_running <= 1'b0;
      if (ftd_seq_half_start) begin
        half_running <= 1'b1;
        any_half <= 1'b1;
        last_c2 <= ftd_seq_half_c2;
        abandoned <= 1'b0;
        read_done_seen <= 1'b0;
      end else if (half_end) begin
        half_running <= 1'b0;
      end
      if (ftd_bm_read_done && half_running) read_done_seen <= 1'b1;
      if (ftd_eng_table_err) abandoned <= 1'b1;
      if (ftd_seq_pi_flush) flush_seen <= 1'b1;
      if (ftd_seq_pi_restart) flush_seen <= 1'b0;
    end
  end

  // Extrinsic accesses of the running half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads  <= '0;
      writes <= '0;
      for (int address = 0; address < FTD_N_MAX; address++) begin
        read_seen[address]  <= 1'b0;
        write_seen[address] <= 1'b0;
      end
    end else if (ftd_seq_half_start) begin
      reads  <= '0;
      writes <= '0;
      for (int address = 0; address < FTD_N_MAX; address++) begin
        read_seen[address]  <= 1'b0;
        write_seen[address] <= 1'b0;
      end
    end else begin
      if (ftd_eng_xr_valid) begin
        reads <= reads + 1'b1;
        read_seen[ftd_eng_xr_addr] <= 1'b1;
      end
      writes <= writes + (FTD_N_W + 1)'($countones(write_taken));
      for (int step = 0; step < STEPS; step++) begin
        if (write_taken[step]) write_seen[ftd_llr_xw_addr[step*FTD_N_W+:FTD_N_W]] <= 1'b1;
      end
    end
  end

  // Slot of each open frame, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_slots <= '0;
    end else begin
      logic [1:0] slots;
      logic position;
      slots = open_slots;
      position = frames_open[1] || (frames_open[0] && !ftd_eng_done);
      if (ftd_eng_done) slots = {1'b0, slots[1]};
      if (assign_frame) slots[position] = ftd_ctl_slot;
      open_slots <= slots;
    end
  end

  // Copy slot from the first copy word, decode slot over the whole frame
  a_copy_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      assign_frame |=> ftd_seq_copy_slot == $past(ftd_ctl_slot));

  a_copy_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !assign_frame |=> $stable(ftd_seq_copy_slot));

  a_decode_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      active || term_running || ftd_seq_term_start |-> $stable(ftd_seq_decode_slot));

  a_decode_slot_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_term_start |-> ftd_seq_decode_slot == open_slots[0]);

  a_done_slot_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done |-> ftd_eng_done_slot == open_slots[0] && ftd_seq_decode_slot == open_slots[0]);

  // Nothing starts on a slot whose derandomizer set-up runs
  assign copy_busy = ftd_bm_setup_busy[ftd_ring_copy_first ? ftd_ctl_slot : ftd_seq_copy_slot];

  a_no_copy_during_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_ring_copy_valid && ftd_ring_copy_engine |-> !copy_busy);

  a_no_decode_during_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_running || half_running || ftd_seq_term_start || ftd_seq_half_start |->
      !ftd_bm_setup_busy[ftd_seq_decode_slot]);

  // Frames are only given to a free engine
  a_assign_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) assign_frame |-> ftd_eng_free);

  a_frames_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      frames_open <= 2'(FRAMES_MAX) && !(ftd_eng_done && frames_open == '0));

  // A copy-in overlaps only the last half, once its channel words are read
  a_no_copy_during_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_ring_copy_valid && ftd_ring_copy_engine |-> !term_running &&
      (!half_running || ((RADIX == 4) && read_done_seen && !last_c2)));

  // Iterations stay within the latched bound
  a_half_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_half_start |-> ftd_seq_iter >= 1 && ftd_seq_iter <= ftd_seq_bound);

  a_done_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done |-> ftd_eng_done_iter <= ftd_eng_done_bound);

  a_done_bound_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done |-> ftd_eng_done_bound == ftd_seq_bound);

  // Halves alternate, constituent 2 first and constituent 1 last
  a_first_half_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_half_start && !any_half |-> ftd_seq_half_c2 && ftd_seq_half_first);

  a_halves_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_half_start && any_half |-> ftd_seq_half_c2 != last_c2);

  a_first_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_half_start |-> ftd_seq_half_first == (ftd_seq_iter == 1));

  a_last_half_c1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done && ftd_eng_done_reason != REASON_TABLE |-> any_half && !last_c2);

  a_table_error_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done && ftd_eng_done_reason == REASON_TABLE |-> abandoned && last_c2);

  // Each step waits for the previous one
  a_half_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_half_start |-> active && !half_running && !term_running);

  a_term_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_term_start |-> frames_open != '0 && !active && !half_running);

  a_done_after_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done |-> active && !half_running && any_half);

  // The permutation stream of a frame starts after the previous frame's flush
  a_restart_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_seq_pi_restart |-> !ftd_seq_pi_flush);

  a_term_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_term_start |-> !flush_seen || ftd_seq_pi_restart);

  // Extrinsic writes: once per address and half, inside the half
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_taken[0] |-> !write_seen[ftd_llr_xw_addr[FTD_N_W-1:0]]);

  a_write_in_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_taken[0] |-> half_running && !ftd_seq_half_start && ftd_llr_xw_addr[FTD_N_W-1:0] < ftd_csr_n);

  a_every_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_end && half_running && !abandoned |->
      (writes + (FTD_N_W + 1)'($countones(
      write_taken
  ))) == {1'b0, ftd_csr_n});

  generate
    if (RADIX == 2) begin : g_radix2
      logic unused_radix4;

      // The pair stream exists at radix-4 only
      assign unused_radix4 = ^{ftd_bm_pair_valid, ftd_bm_pair_ready, ftd_bm_pair_k, ftd_bm_pair_single,
                               ftd_bm_pair_last};

      // Extrinsic addresses: read once, then written once, per half
      a_read_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_eng_xr_valid && !ftd_seq_half_start |-> half_running && !read_seen[ftd_eng_xr_addr]);

      a_write_after_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_eng_xw_valid[0] |-> read_seen[ftd_llr_xw_addr]);

      a_read_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_eng_xr_valid |-> ftd_eng_xr_addr < ftd_csr_n);

      a_every_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_llr_half_done && !abandoned |-> reads == {1'b0, ftd_csr_n});

      // A flagged entry is never taken as an address
      a_flagged_not_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_pi_addr_valid && ftd_pi_addr_err[0] |-> !ftd_pi_addr_ready);

      // The step stream of a half ends at step N - 1 and is over before the next half
      a_last_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_bm_step_valid && ftd_bm_step_last |-> ftd_bm_step_k == ftd_csr_n - 1'b1);

      a_steps_in_half :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_bm_step_valid && ftd_bm_step_ready |-> half_running);

      a_half_starts_idle :
      assert property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start |-> !ftd_bm_busy);

      // The join never overruns its FIFO
      a_join_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_eng_join_valid_s1 |-> ftd_eng_join_in_ready);

    end else begin : g_radix4
      logic unused_radix2;

      // The single-step stream and the join exist at radix-2 only
      assign unused_radix2 = ^{ftd_eng_join_valid_s1, ftd_eng_join_in_ready, ftd_bm_busy, ftd_bm_step_valid,
                               ftd_bm_step_ready, ftd_bm_step_k, ftd_bm_step_last, ftd_pi_addr_valid,
                               ftd_pi_addr_ready, ftd_pi_addr_err, read_seen[0]};

      // The high write of a pair goes to another address than the low one
      a_write_once_high :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_taken[1] |-> !write_seen[ftd_llr_xw_addr[FTD_N_W+:FTD_N_W]] &&
          !(write_taken[0] && (ftd_llr_xw_addr[FTD_N_W+:FTD_N_W] == ftd_llr_xw_addr[FTD_N_W-1:0])));

      a_write_in_half_high :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_taken[1] |-> half_running && ftd_llr_xw_addr[FTD_N_W+:FTD_N_W] < ftd_csr_n);

      // The pair stream of a half ends at the pair of step N - 1
      a_last_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_bm_pair_valid && ftd_bm_pair_last |->
          (ftd_bm_pair_k == ((ftd_csr_n - 1'b1) & ~FTD_N_W'(1))) && (ftd_bm_pair_single == ftd_csr_n[0]));

      a_single_only_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_bm_pair_valid && ftd_bm_pair_single |-> ftd_bm_pair_last);

      a_pairs_in_half :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_bm_pair_valid && ftd_bm_pair_ready |-> half_running);

      a_read_done_in_half :
      assert property (@(posedge clk) disable iff (!rst_n)
          ftd_bm_read_done |-> half_running && !read_done_seen);

      a_half_ends_after_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          half_end && half_running |-> read_done_seen);

      c_overlap :
      cover property (@(posedge clk) disable iff (!rst_n) assign_frame && half_running);

      c_overlap_two_slots :
      cover property (@(posedge clk) disable iff (!rst_n)
          assign_frame && half_running && (ftd_ctl_slot != ftd_seq_decode_slot));

      c_overlap_loaded :
      cover property (@(posedge clk) disable iff (!rst_n)
          ftd_seq_term_start && (frames_open == 2'd1) && $past(
          frames_open == 2'd2
      ));

    end
  endgenerate

  // Coverage
  c_table_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done && ftd_eng_done_reason == REASON_TABLE);

  c_early_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_eng_done && ftd_eng_done_iter < ftd_eng_done_bound);

  c_setup_during_half :
  cover property (@(posedge clk) disable iff (!rst_n) half_running && (ftd_bm_setup_busy != '0));

  c_done_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_slot);

endmodule

bind ftd_engine ftd_eng_sva #(
    .RADIX(RADIX)
) u_eng_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_n(ftd_eng_n),
    .ftd_ring_copy_valid(ftd_ring_copy_valid),
    .ftd_ring_copy_first(ftd_ring_copy_first),
    .ftd_ring_copy_engine(ftd_ring_copy_engine),
    .ftd_ctl_slot(ftd_ctl_slot),
    .ftd_seq_copy_slot(ftd_seq_copy_slot),
    .ftd_seq_decode_slot(ftd_seq_decode_slot),
    .ftd_bm_setup_busy(ftd_bm_setup_busy),
    .ftd_eng_done_slot(ftd_eng_done_slot),
    .ftd_eng_free(ftd_eng_free),
    .ftd_seq_term_start(ftd_seq_term_start),
    .ftd_siso_term_done(ftd_siso_term_done),
    .ftd_seq_half_start(ftd_seq_half_start),
    .ftd_seq_half_c2(ftd_seq_half_c2),
    .ftd_seq_half_first(ftd_seq_half_first),
    .ftd_seq_iter(ftd_seq_iter),
    .ftd_seq_bound(ftd_seq_bound),
    .ftd_llr_half_done(ftd_llr_half_done),
    .ftd_eng_table_err(ftd_eng_table_err),
    .ftd_eng_done(ftd_eng_done),
    .ftd_eng_done_iter(ftd_eng_done_iter),
    .ftd_eng_done_bound(ftd_eng_done_bound),
    .ftd_eng_done_reason(ftd_eng_done_reason),
    .ftd_eng_xr_valid(ftd_eng_xr_valid),
    .ftd_eng_xr_addr(ftd_eng_xr_addr),
    .ftd_eng_xw_valid(ftd_eng_xw_valid),
    .ftd_llr_xw_addr(ftd_llr_xw_addr),
    .ftd_eng_join_valid_s1(ftd_eng_join_valid_s1),
    .ftd_eng_join_in_ready(ftd_eng_join_in_ready),
    .ftd_bm_busy(ftd_bm_busy),
    .ftd_bm_step_valid(ftd_bm_step_valid),
    .ftd_bm_step_ready(ftd_bm_step_ready),
    .ftd_bm_step_k(ftd_bm_step_k),
    .ftd_bm_step_last(ftd_bm_step_last),
    .ftd_pi_addr_valid(ftd_pi_addr_valid),
    .ftd_pi_addr_ready(ftd_pi_addr_ready),
    .ftd_pi_addr_err(ftd_pi_addr_err),
    .ftd_bm_read_done(ftd_bm_read_done),
    .ftd_bm_pair_valid(ftd_bm_pair_valid),
    .ftd_bm_pair_ready(ftd_bm_pair_ready),
    .ftd_bm_pair_k(ftd_bm_pair_k),
    .ftd_bm_pair_single(ftd_bm_pair_single),
    .ftd_bm_pair_last(ftd_bm_pair_last),
    .ftd_eng_hold(ftd_eng_hold),
    .ftd_pi_xw_done(ftd_pi_xw_done),
    .ftd_seq_pi_restart(ftd_seq_pi_restart),
    .ftd_seq_pi_flush(ftd_seq_pi_flush)
);
