// Scheduler and sequencer proof

module ftd_ctl_formal #(
    parameter int RADIX = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [2*6-1:0] iter_max,
    input logic [79:0] budget,
    input logic [13:0] ring_fill,
    input logic head_ready,
    input logic head_slot,
    input logic [1:0] eng_free,
    input logic [1:0] eng_next_bank,
    input logic [1:0] stop_mode,
    input logic [11:0] theta,
    input logic crc_en,
    input logic copy_valid,
    input logic copy_first,
    input logic copy_engine,
    input logic [5:0] bound,
    input logic slot,
    input logic [5:0] cap,
    input logic [3:0] setup_busy,
    input logic load_done,
    input logic term_done,
    input logic half_done,
    input logic read_done,
    input logic xw_done,
    input logic [13:0] min_abs,
    input logic crc_pass,
    input logic [15:0] errors,
    input logic table_err,
    input logic release_pulse,
    input logic release_bank
);

  // Scheduler with two engines
  logic assign_valid;
  logic [1:0] assign_engine;
  logic [5:0] sched_bound;
  logic sched_slot;
  logic [5:0] sched_cap;
  logic sched_cap_active;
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
      .ftd_ring_head_time(64'd0),
      .ftd_ring_head_snr(16'd0),
      .ftd_ring_head_slip(8'd0),
      .ftd_ring_head_flags(8'd0),
      .ftd_ring_head_slot(head_slot),
      .ftd_eng_free(eng_free),
      .ftd_eng_setup_busy(setup_busy),
      .ftd_eng_next_bank(eng_next_bank),
      .ftd_ctl_assign(assign_valid),
      .ftd_ctl_assign_engine(assign_engine),
      .ftd_ctl_bound(sched_bound),
      .ftd_ctl_slot(sched_slot),
      .ftd_ctl_cap(sched_cap),
      .ftd_ctl_cap_active(sched_cap_active),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(ctx_engine),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_time(ctx_time),
      .ftd_ctl_ctx_snr(ctx_snr),
      .ftd_ctl_ctx_slip(ctx_slip),
      .ftd_ctl_ctx_flags(ctx_flags),
      .ftd_ctl_ctx_slot(ctx_slot)
  );

  // Sequencer of one engine
  logic term_start;
  logic half_start;
  logic half_c2;
  logic half_first;
  logic dec_bank;
  logic [5:0] seq_iter;
  logic [5:0] seq_bound;
  logic pi_restart;
  logic pi_flush;
  logic done;
  logic done_bank;
  logic [5:0] done_iter;
  logic [5:0] done_bound;
  logic [3:0] done_reason;
  logic [1:0] done_crc;
  logic [15:0] done_errors;
  logic next_bank;
  logic free;
  logic idle;
  logic copy_slot;
  logic decode_slot;
  logic done_slot;

  ftd_ctl_seq #(
      .RADIX(RADIX)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_stop_mode(stop_mode),
      .ftd_csr_theta(theta),
      .ftd_csr_crc_en(crc_en),
      .ftd_ring_copy_valid(copy_valid),
      .ftd_ring_copy_first(copy_first),
      .ftd_ring_copy_engine(copy_engine),
      .ftd_ctl_bound(bound),
      .ftd_ctl_slot(slot),
      .ftd_ctl_cap(cap),
      .ftd_bm_load_done(load_done),
      .ftd_seq_term_start(term_start),
      .ftd_siso_term_done(term_done),
      .ftd_seq_half_start(half_start),
      .ftd_seq_half_c2(half_c2),
      .ftd_seq_half_first(half_first),
      .ftd_seq_dec_bank(dec_bank),
      .ftd_seq_iter(seq_iter),
      .ftd_seq_bound(seq_bound),
      .ftd_seq_copy_slot(copy_slot),
      .ftd_seq_decode_slot(decode_slot),
      .ftd_llr_half_done(half_done),
      .ftd_llr_min_abs(min_abs),
      .ftd_llr_crc_pass(crc_pass),
      .ftd_llr_errors(errors),
      .ftd_eng_table_err(table_err),
      .ftd_bm_read_done(read_done),
      .ftd_pi_xw_done(xw_done),
      .ftd_seq_pi_restart(pi_restart),
      .ftd_seq_pi_flush(pi_flush),
      .ftd_eng_done(done),
      .ftd_eng_done_bank(done_bank),
      .ftd_eng_done_iter(done_iter),
      .ftd_eng_done_bound(done_bound),
      .ftd_eng_done_reason(done_reason),
      .ftd_eng_done_crc(done_crc),
      .ftd_eng_done_errors(done_errors),
      .ftd_eng_done_slot(done_slot),
      .ftd_eng_next_bank(next_bank),
      .ftd_out_release(release_pulse),
      .ftd_out_release_bank(release_bank),
      .ftd_eng_free(free),
      .ftd_eng_idle(idle)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Track what the sequencer was given
  // Frames leave in the order they came, so a frame taken during the last
  // half of another waits behind it in the second entry.
  logic [1:0] bank_owned;
  logic [1:0] bank_done;
  logic frame_open;
  logic [5:0] frame_bound;
  logic frame_bank;
  logic frame_slot;
  logic queued_slot;
  logic last_slot;
  logic start_frame;
  logic [1:0] frames;
  logic [5:0] queued_bound;
  logic queued_bank;
  logic active;
  logic half_running;
  logic read_seen;
  logic half_end;
  logic flush_seen;

  assign frame_open = frames != 2'd0;
  assign half_end = (RADIX == 4) ? xw_done : half_done;

  assign start_frame = copy_valid && copy_engine && copy_first && free;

  // Copies, bounds and releases keep to the interface
  always @(*) begin
    if (copy_valid && copy_engine && copy_first) begin
      assume (free);
    end
    assume (bound != 6'd0);
    if (release_pulse) begin
      assume (bank_owned[release_bank] && bank_done[release_bank]);
    end
    assume (!(RADIX == 2 && (read_done || xw_done)));

    // A table error comes from a permutation entry, so only in constituent-2 halves
    if (RADIX == 4) begin
      assume (!table_err || half_c2);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_owned   <= 2'b00;
      bank_done    <= 2'b00;
      frames       <= 2'd0;
      frame_bound  <= 6'd0;
      frame_bank   <= 1'b0;
      frame_slot   <= 1'b0;
      queued_slot  <= 1'b0;
      last_slot    <= 1'b0;
      queued_bound <= 6'd0;
      queued_bank  <= 1'b0;
      active       <= 1'b0;
      half_running <= 1'b0;
      read_seen    <= 1'b0;
      flush_seen   <= 1'b0;
    end else begin
      frames <= frames + 2'(start_frame) - 2'(done);
      if (done) begin
        frame_bound <= queued_bound;
        frame_bank  <= queued_bank;
        frame_slot  <= queued_slot;
      end
      if (start_frame && (frames == 2'd0 || (frames == 2'd1 && done))) begin
        frame_bound <= bound;
        frame_bank  <= next_bank;
        frame_slot  <= slot;
      end else if (start_frame) begin
        queued_bound <= bound;
        queued_bank  <= next_bank;
        queued_slot  <= slot;
      end
      if (start_frame) last_slot <= slot;
      if (term_start) active <= 1'b1;
      if (done) active <= 1'b0;
      // The sequencer takes an end of half even in the half's first cycle
      half_running <= (half_running || half_start) && !half_end;
      if (half_start) read_seen <= read_done;
      else if (read_done && half_running) read_seen <= 1'b1;
      if (pi_flush) flush_seen <= 1'b1;
      if (pi_restart) flush_seen <= 1'b0;
      for (int bank = 0; bank < 2; bank++) begin
        if (start_frame && (next_bank == bank[0])) begin
          bank_owned[bank] <= 1'b1;
          bank_done[bank]  <= 1'b0;
        end else if (release_pulse && (release_bank == bank[0])) begin
          bank_owned[bank] <= 1'b0;
          bank_done[bank]  <= 1'b0;
        end
        if (done && (done_bank == bank[0])) begin
          bank_done[bank] <= 1'b1;
        end
      end
    end
  end

  // An engine stays claimed from its assignment until it lowers its free flag
  logic [1:0] claimed;
  logic [1:0] assigned_before;
  logic [5:0] iter_max_before;
  logic slot_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed <= 2'b00;
      assigned_before <= 2'b00;
      iter_max_before <= 6'd0;
      slot_before <= 1'b0;
    end else begin
      claimed <= (claimed & eng_free) | assign_engine;
      assigned_before <= assign_engine;
      iter_max_before <= iter_max[6*int'(head_slot)+:6];
      slot_before <= head_slot;
    end
  end

  // Check engine choice, banks and bounds
  always @(*) begin
    if (rst_n) begin
      assert ((assign_engine & ~(eng_free & ~claimed)) == 2'b00);
      assert ((assign_engine & {setup_busy[2+int'(head_slot)], setup_busy[int'(head_slot)]}) == 2'b00);
      assert (assign_engine != 2'b11);
      assert (assign_valid == (assign_engine != 2'b00));
      if (ctx_valid) begin
        assert ((ctx_engine == assigned_before) && (sched_bound <= iter_max_before));
        assert ((ctx_slot == slot_before) && (sched_slot == slot_before));
      end
      if (start_frame) begin
        assert (!bank_owned[next_bank]);
      end
      if (done) begin
        assert (frame_open && (done_bank == frame_bank) && (done_bound == frame_bound));
        assert ((done_iter != 6'd0) && (done_iter <= done_bound));
      end
      if (active) begin
        assert ((seq_bound == frame_bound) && (seq_iter <= seq_bound));
      end

      // Each frame keeps its slot from its copy-in to its record
      if (done) begin
        assert (done_slot == decode_slot);
        assert (decode_slot == frame_slot);
      end
      if (active || term_start) begin
        assert (decode_slot == frame_slot);
      end
      if (frame_open) begin
        assert (copy_slot == last_slot);
      end

      // A second frame only at radix-4, during a last half whose channel
      // words are read, and never behind an abandoned frame. A frame known to
      // be in its last half can still report CRC or combined when its CRC
      // passes in that half.
      assert (frames <= ((RADIX == 4) ? 2'd2 : 2'd1));
      if (start_frame && frame_open && !done) begin
        assert ((RADIX == 4) && active && !half_c2 && (read_seen || !half_running));
      end
      if (done && (frames == 2'd2)) begin
        assert (done_reason != 4'd5);
      end

      // The frame behind starts only once the one before has left
      if (term_start) begin
        assert (frame_open && !active && !half_running);
        assert (!flush_seen || pi_restart);
      end
      if (half_start) begin
        assert (active && !half_running);
      end
      if (done) begin
        assert (active && !half_running);
      end
      assert (!(pi_restart && pi_flush));
    end
  end

endmodule
