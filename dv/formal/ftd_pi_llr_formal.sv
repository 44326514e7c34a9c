// Extrinsic access proof

module ftd_pi_llr_formal #(
    parameter int N = 20
) (
    clk,
    rst_n,
    copy_valid,
    copy_data,
    copy_first,
    copy_last,
    copy_engine,
    bound,
    cap,
    release_pulse,
    release_bank,
    dec_addr,
    dec_bank,
    read_valid,
    read_index,
    other_restart,
    other_flush,
    other_ready,
    watched,
    table_entries,
    watched_slot,
    outside_data,
    labels_a,
    labels_b,
    punct_masks,
    punct_period,
    tail_mask,
    reg_len,
    derand_en,
    derand_taps,
    derand_seed,
    derand_len,
    kappa,
    acq_len,
    stop_mode,
    theta,
    crc_en,
    crc_wide,
    crc_poly,
    crc_init,
    corr
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam int WORDS = (N + FTD_PI_PER_WORD - 1) / FTD_PI_PER_WORD;
  localparam int SLOTS = WORDS * FTD_PI_PER_WORD;
  localparam logic [FTD_N_W-1:0] N_VALUE = FTD_N_W'(N);

  // Keep to one window, where the core returns the steps last first
  if (N > FTD_WIN) begin : g_one_window
    $error("N must not exceed one window");
  end

  input logic clk;
  input logic rst_n;
  input logic copy_valid;
  input logic [FTD_RING_WORD_W-1:0] copy_data;
  input logic copy_first;
  input logic copy_last;
  input logic copy_engine;
  input logic [FTD_ITER_W-1:0] bound;
  input logic [FTD_ITER_W-1:0] cap;
  input logic release_pulse;
  input logic release_bank;
  input logic [FTD_DEC_ADDR_W-1:0] dec_addr;
  input logic dec_bank;
  input logic read_valid;
  input logic [FTD_N_W-1:0] read_index;
  input logic other_restart;
  input logic other_flush;
  input logic other_ready;
  input logic [FTD_N_W-1:0] watched;
  input logic [SLOTS*FTD_PI_ENTRY_W-1:0] table_entries;
  input logic [FTD_N_W-1:0] watched_slot;
  input logic [FTD_PI_DATA_W-1:0] outside_data;
  input logic [FTD_LABELS_W-1:0] labels_a;
  input logic [FTD_LABELS_W-1:0] labels_b;
  input logic [FTD_BM_MASKS_W-1:0] punct_masks;
  input logic [FTD_BM_PERIOD_W-1:0] punct_period;
  input logic [FTD_OUTS_TAIL-1:0] tail_mask;
  input logic [FTD_CW_W-1:0] reg_len;
  input logic derand_en;
  input logic [FTD_LFSR_W-1:0] derand_taps;
  input logic [FTD_LFSR_W-1:0] derand_seed;
  input logic [FTD_LFSR_LEN_W-1:0] derand_len;
  input logic [FTD_KAPPA_W-1:0] kappa;
  input logic [FTD_ACQ_W-1:0] acq_len;
  input logic [1:0] stop_mode;
  input logic [FTD_THETA_W-1:0] theta;
  input logic crc_en;
  input logic crc_wide;
  input logic [FTD_CRC_W-1:0] crc_poly;
  input logic [FTD_CRC_W-1:0] crc_init;
  input logic [FTD_CORR_TABLE_W-1:0] corr;

  // Permutation table shared with a second engine
  logic [1:0] restart;
  logic [1:0] flush;
  logic [1:0] addr_valid;
  logic [1:0] addr_ready;
  logic [2*FTD_PI_ENTRY_W-1:0] addr_data;
  logic [1:0] addr_err;
  logic pi_load_done;
  logic pi_rd_done;
  logic [FTD_PI_ENTRY_W-1:0] pi_rd_data;
  logic [FTD_PI_FLAGS_W-1:0] pi_rd_flags;
  logic ecc_corr;
  logic ecc_uncorr;
  logic engine_ready;
  logic engine_restart;
  logic engine_flush;

  assign restart = {other_restart, engine_restart};
  assign flush = {other_flush, engine_flush};
  assign addr_ready = {other_ready, engine_ready};

  ftd_pi #(
      .ENGINES(2)
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n({N_VALUE, N_VALUE}),
      .ftd_csr_pi_base({(2 * FTD_PI_ADDR_W) {1'b0}}),
      .ftd_eng_slot(2'b00),
      .ftd_csr_pi_load_valid(1'b0),
      .ftd_csr_pi_load_index({FTD_N_W{1'b0}}),
      .ftd_csr_pi_load_data({FTD_PI_ENTRY_W{1'b0}}),
      .ftd_csr_pi_commit(1'b0),
      .ftd_pi_load_done(pi_load_done),
      .ftd_csr_pi_inject({FTD_PI_INJECT_W{1'b0}}),
      .ftd_csr_pi_rd_valid(read_valid),
      .ftd_csr_pi_rd_index(read_index),
      .ftd_pi_rd_done(pi_rd_done),
      .ftd_pi_rd_data(pi_rd_data),
      .ftd_pi_rd_flags(pi_rd_flags),
      .ftd_seq_pi_restart(restart),
      .ftd_seq_pi_flush(flush),
      .ftd_pi_addr_valid(addr_valid),
      .ftd_pi_addr_ready(addr_ready),
      .ftd_pi_addr_data(addr_data),
      .ftd_pi_addr_err(addr_err),
      .ftd_pi_ecc_corr(ecc_corr),
      .ftd_pi_ecc_uncorr(ecc_uncorr)
  );

  // Engine with the step stream and the recursion core cut free
  logic done;
  logic done_bank;
  logic [FTD_ITER_W-1:0] done_iter;
  logic [FTD_ITER_W-1:0] done_bound;
  logic [FTD_REASON_W-1:0] done_reason;
  logic [FTD_CRCRES_W-1:0] done_crc;
  logic [FTD_SEQ_ERR_W-1:0] done_errors;
  logic next_bank;
  logic [FTD_DEC_WORD_W-1:0] dec_data;
  logic engine_free;
  logic [1:0] engine_setup_busy;
  logic engine_idle;
  logic done_slot;
  logic engine_slot;

  ftd_engine #(
      .LOGMAP(1)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply(1'b0),
      .ftd_csr_apply_slot(1'b0),
      .ftd_csr_n({2{N_VALUE}}),
      .ftd_csr_labels_a({2{labels_a}}),
      .ftd_csr_labels_b({2{labels_b}}),
      .ftd_csr_punct_masks({2{punct_masks}}),
      .ftd_csr_punct_period({2{punct_period}}),
      .ftd_csr_tail_mask({2{tail_mask}}),
      .ftd_csr_reg_len({2{reg_len}}),
      .ftd_csr_derand_en({2{derand_en}}),
      .ftd_csr_derand_taps({2{derand_taps}}),
      .ftd_csr_derand_seed({2{derand_seed}}),
      .ftd_csr_derand_len({2{derand_len}}),
      .ftd_csr_kappa({2{kappa}}),
      .ftd_csr_acq_len({2{acq_len}}),
      .ftd_csr_stop_mode({2{stop_mode}}),
      .ftd_csr_theta({2{theta}}),
      .ftd_csr_crc_en({2{crc_en}}),
      .ftd_csr_crc_wide({2{crc_wide}}),
      .ftd_csr_crc_poly({2{crc_poly}}),
      .ftd_csr_crc_init({2{crc_init}}),
      .ftd_csr_corr(corr),
      .ftd_ring_copy_valid(copy_valid),
      .ftd_ring_copy_data(copy_data),
      .ftd_ring_copy_first(copy_first),
      .ftd_ring_copy_last(copy_last),
      .ftd_ring_copy_engine(copy_engine),
      .ftd_ctl_bound(bound),
      .ftd_ctl_slot(1'b0),
      .ftd_ctl_cap(cap),
      .ftd_pi_addr_valid(addr_valid[0]),
      .ftd_pi_addr_ready(engine_ready),
      .ftd_pi_addr_data(addr_data[FTD_PI_ENTRY_W-1:0]),
      .ftd_pi_addr_err(addr_err[0]),
      .ftd_seq_pi_restart(engine_restart),
      .ftd_seq_pi_flush(engine_flush),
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
      .ftd_out_dec_addr(dec_addr),
      .ftd_out_dec_bank(dec_bank),
      .ftd_eng_dec_data(dec_data),
      .ftd_eng_free(engine_free),
      .ftd_eng_setup_busy(engine_setup_busy),
      .ftd_eng_idle(engine_idle),
      .ftd_eng_slot(engine_slot)
  );

  // Signals inside the engine
  logic half_start;
  logic half_c2;
  logic half_done;
  logic abandoned;
  logic read_en;
  logic [FTD_N_W-1:0] read_addr;
  logic write_en;
  logic [FTD_N_W-1:0] write_addr;
  logic step_valid;
  logic step_ready;
  logic [FTD_N_W-1:0] step_k;
  logic step_last;
  logic core_in_valid;
  logic core_in_ready;
  logic [FTD_N_W-1:0] core_in_addr;
  logic core_out_valid;
  logic [FTD_N_W-1:0] core_out_k;
  logic [FTD_N_W-1:0] core_out_addr;
  logic core_out_last;

  assign half_start = u_engine.ftd_seq_half_start;
  assign half_c2 = u_engine.ftd_seq_half_c2;
  assign half_done = u_engine.ftd_llr_half_done;
  assign abandoned = u_engine.ftd_eng_abandoned;
  assign read_en = u_engine.ftd_eng_xr_valid;
  assign read_addr = u_engine.ftd_eng_xr_addr;
  assign write_en = u_engine.ftd_eng_xw_valid;
  assign write_addr = u_engine.ftd_llr_xw_addr;
  assign step_valid = u_engine.ftd_bm_step_valid;
  assign step_ready = u_engine.ftd_bm_step_ready;
  assign step_k = u_engine.ftd_bm_step_k;
  assign step_last = u_engine.ftd_bm_step_last;
  assign core_in_valid = u_engine.ftd_siso_in_valid;
  assign core_in_ready = u_engine.ftd_siso_in_ready;
  assign core_in_addr = u_engine.ftd_siso_in_addr;
  assign core_out_valid = u_engine.ftd_siso_out_valid;
  assign core_out_k = u_engine.ftd_siso_out_k;
  assign core_out_addr = u_engine.ftd_siso_out_addr;
  assign core_out_last = u_engine.ftd_siso_out_last;

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Hold the table, the watched address and the profile from the first cycle
  logic [SLOTS*FTD_PI_ENTRY_W+2*FTD_N_W-1:0] table_first;
  logic [2*FTD_LABELS_W+FTD_BM_MASKS_W+FTD_BM_PERIOD_W+FTD_OUTS_TAIL+FTD_CW_W-1:0] layout_first;
  logic [1+2*FTD_LFSR_W+FTD_LFSR_LEN_W+FTD_KAPPA_W+FTD_ACQ_W+2+FTD_THETA_W-1:0] decode_first;
  logic [2+2*FTD_CRC_W+FTD_CORR_TABLE_W-1:0] check_first;

  always @(posedge clk) begin
    if (!started) begin
      table_first <= {table_entries, watched, watched_slot};
      layout_first <= {labels_a, labels_b, punct_masks, punct_period, tail_mask, reg_len};
      decode_first <= {
        derand_en, derand_taps, derand_seed, derand_len, kappa, acq_len, stop_mode, theta
      };
      check_first <= {crc_en, crc_wide, crc_poly, crc_init, corr};
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume ({table_entries, watched, watched_slot} == table_first);
      assume ({labels_a, labels_b, punct_masks, punct_period, tail_mask, reg_len} == layout_first);
      assume ({derand_en, derand_taps, derand_seed, derand_len, kappa, acq_len, stop_mode, theta} ==
              decode_first);
      assume ({crc_en, crc_wide, crc_poly, crc_init, corr} == check_first);
    end
  end

  // Follow the half, the stream of engine 0 and the steps on each side of the core
  logic half_running;
  logic [FTD_N_W-1:0] taken;
  logic [FTD_N_W-1:0] steps_issued;
  logic [FTD_N_W-1:0] steps_in;
  logic [FTD_N_W-1:0] steps_out;
  logic [FTD_N_W-1:0] steps_written;
  logic [FTD_N_W-1:0] steps_ended;
  logic [FTD_N_W-1:0] core_addr[N];
  logic watched_read;
  logic watched_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (engine_restart) begin
      taken <= '0;
    end else if (addr_valid[0] && engine_ready) begin
      taken <= taken + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_running <= 1'b0;
      steps_issued <= '0;
      steps_in <= '0;
      steps_out <= '0;
      steps_written <= '0;
      steps_ended <= '0;
      watched_read <= 1'b0;
      watched_written <= 1'b0;
    end else if (half_start) begin
      half_running <= 1'b1;
      steps_issued <= '0;
      steps_in <= '0;
      steps_out <= '0;
      steps_written <= '0;
      steps_ended <= '0;
      watched_read <= 1'b0;
      watched_written <= 1'b0;
    end else begin
      if (half_done) begin
        half_running <= 1'b0;
      end
      if (step_valid && step_ready) begin
        steps_issued <= steps_issued + 1'b1;
      end
      if (core_in_valid && core_in_ready) begin
        steps_in <= steps_in + 1'b1;
      end
      if (core_out_valid) begin
        steps_out <= steps_out + 1'b1;
      end
      if (write_en) begin
        steps_written <= steps_written + 1'b1;
      end
      if (u_engine.u_llr.ftd_llr_ext_xw_valid) begin
        steps_ended <= steps_ended + 1'b1;
      end
      if (read_en && (read_addr == watched)) begin
        watched_read <= 1'b1;
      end
      if (write_en && (write_addr == watched)) begin
        watched_written <= 1'b1;
      end
    end
  end

  // View the table by entry and by word
  logic [FTD_PI_ENTRY_W-1:0] table_entry[  SLOTS];
  logic [ FTD_PI_DATA_W-1:0] table_word [WORDS+1];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_entry
    assign table_entry[slot] = table_entries[slot*FTD_PI_ENTRY_W+:FTD_PI_ENTRY_W];
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    assign table_word[word] = table_entries[word*FTD_PI_DATA_W+:FTD_PI_DATA_W];
  end

  assign table_word[WORDS] = outside_data;

  // Take a table whose entries are below N and which holds the watched address once
  // A permutation of 0 .. N - 1 has both properties. Naming the slot of the
  // watched address spares the solver a pigeonhole argument.
  for (genvar slot = 0; slot < N; slot++) begin : g_table
    always @(*) begin
      assume (table_entry[slot] < N_VALUE);
      assume ((table_entry[slot] == watched) == (watched_slot == FTD_N_W'(slot)));
    end
  end

  // Record the address of each step the core takes
  always @(posedge clk) begin
    if (core_in_valid && core_in_ready && (steps_in < N_VALUE)) begin
      core_addr[steps_in] <= core_in_addr;
    end
  end

  // Keep the neighbours to their interface rules
  always @(*) begin
    assume ((watched < N_VALUE) && (watched_slot < N_VALUE));

    // A frame goes only to a free engine, with a bound of 1 to 32
    if (copy_valid && copy_engine && copy_first) begin
      assume (engine_free);
      assume ((bound >= 6'd1) && (bound <= 6'(FTD_ITER_MAX)));
    end

    // Register reads of the table only while quiesced
    if (read_valid) begin
      assume (engine_idle && !(copy_valid && copy_first) && !u_pi.g_stream[1].u_stream.active);
    end
    assume (!(other_restart && other_flush));

    // Steps 0 to N - 1 in order, within the half
    if (step_valid) begin
      assume (half_running && (steps_issued < N_VALUE));
      assume (step_k == steps_issued);
      assume (step_last == (steps_issued == N_VALUE - 1'b1));
    end

    // The core returns each step once it has taken it, last step first, with its address
    if (core_out_valid) begin
      assume (half_running && !half_start && (steps_out < N_VALUE));
      assume (core_out_k == N_VALUE - 1'b1 - steps_out);
      assume (core_out_k < steps_in);
      assume (core_out_last == (core_out_k == '0));
      assume (core_out_addr == core_addr[(core_out_k<N_VALUE)?core_out_k : '0]);
    end
  end

  // Read the table words from the permutation RAM
  // The SECDED decoder is cut free and either returns the word as stored or
  // flags it uncorrectable, so errors reach the engine as flagged entries.
  logic [FTD_PI_ADDR_W-1:0] ram_word;
  logic [FTD_PI_DATA_W-1:0] ram_data;

  always @(posedge clk) begin
    if (u_pi.ram_en && !u_pi.ram_we) begin
      ram_word <= u_pi.ram_addr;
    end
  end

  assign ram_data = table_word[(ram_word<FTD_PI_ADDR_W'(WORDS))?ram_word : FTD_PI_ADDR_W'(WORDS)];

  always @(*) begin
    assume (u_pi.ram_rdata[FTD_PI_DATA_W-1:0] == ram_data);
    assume (u_pi.uncorrectable_s2 || (u_pi.fixed_s2 == u_pi.data_s2));
  end

  // Check the accesses of the half
  always @(*) begin
    if (rst_n) begin
      if (u_pi.ram_en && !u_pi.register_grant) begin
        assert (u_pi.ram_addr < FTD_PI_ADDR_W'(WORDS));
      end
      if (read_en) begin
        assert (half_running && !half_start && (read_addr < N_VALUE));
      end
      if (write_en) begin
        assert (half_running && !half_start && (write_addr < N_VALUE));
      end
      if (read_en && (read_addr == watched)) begin
        assert (!watched_read);
      end
      if (write_en && (write_addr == watched)) begin
        assert (watched_read && !watched_written);
      end
      if (half_done && !abandoned) begin
        assert (watched_read && watched_written);
      end
    end
  end

  // Strengthen the properties so that they are inductive
  // These facts hold in every reachable state and tie the stream, the join
  // and the output stage to the steps of the half. With them, induction over
  // three steps closes the proof.
  localparam logic [FTD_PI_ADDR_W-1:0] LAST_WORD = FTD_PI_ADDR_W'(WORDS - 1);
  localparam int ENTRY_ERR = FTD_PI_DATA_W;
  localparam int ENTRY_LAST = FTD_PI_DATA_W + 1;

  logic stream_active;
  logic [FTD_PI_EPOCH_W-1:0] stream_epoch;
  logic [FTD_PI_ADDR_W-1:0] stream_word;
  logic [FTD_PI_FIFO_COUNT_W-1:0] stream_count;
  logic [FTD_PI_INFLIGHT_W-1:0] stream_inflight;
  logic [FTD_PI_SLOT_W-1:0] stream_slot;
  logic [FTD_PI_DATA_W+1:0] stream_head;
  logic [FTD_PI_DATA_W+1:0] stream_next;
  logic own_s1;
  logic own_s2;
  logic current_s1;
  logic current_s2;
  logic [FTD_PI_ADDR_W-1:0] words_done;
  logic [FTD_PI_ADDR_W-1:0] words_held;
  logic [FTD_PI_DATA_W-1:0] head_word;
  logic [FTD_PI_DATA_W-1:0] next_word;
  logic [FTD_PI_DATA_W-1:0] fetched_word;

  assign stream_active = u_pi.g_stream[0].u_stream.active;
  assign stream_epoch = u_pi.g_stream[0].u_stream.epoch;
  assign stream_word = u_pi.g_stream[0].u_stream.word_index;
  assign stream_count = u_pi.g_stream[0].u_stream.count;
  assign stream_inflight = u_pi.g_stream[0].u_stream.inflight;
  assign stream_slot = u_pi.g_stream[0].u_stream.position;
  assign stream_head = u_pi.g_stream[0].u_stream.entries[u_pi.g_stream[0].u_stream.read_ptr];
  assign stream_next = u_pi.g_stream[0].u_stream.entries[!u_pi.g_stream[0].u_stream.read_ptr];
  assign own_s1 = u_pi.read_s1 && !u_pi.csr_s1 && (u_pi.engine_s1 == 1'b0);
  assign own_s2 = u_pi.read_s2 && !u_pi.csr_s2 && (u_pi.engine_s2 == 1'b0);
  assign current_s1 = own_s1 && (u_pi.epoch_s1 == stream_epoch);
  assign current_s2 = own_s2 && (u_pi.epoch_s2 == stream_epoch);
  assign words_done = (taken == N_VALUE) ? FTD_PI_ADDR_W'(WORDS) : FTD_PI_ADDR_W'(taken >> FTD_PI_SLOT_W);
  assign words_held = words_done + FTD_PI_ADDR_W'(stream_count);
  assign head_word = table_word[(words_done < FTD_PI_ADDR_W'(WORDS)) ? words_done : FTD_PI_ADDR_W'(WORDS)];
  assign next_word = table_word[(words_done + 1'b1 < FTD_PI_ADDR_W'(WORDS)) ? words_done + 1'b1 : FTD_PI_ADDR_W'(WORDS)];
  assign fetched_word = table_word[(words_held < FTD_PI_ADDR_W'(WORDS)) ? words_held : FTD_PI_ADDR_W'(WORDS)];

  // Step of the half that carries the watched address
  logic [FTD_N_W-1:0] watched_position;

  assign watched_position = half_c2 ? watched_slot : watched;

  // Address each step of the half should carry
  function automatic logic [FTD_N_W-1:0] step_address(input logic [FTD_N_W-1:0] step);
    if (half_c2 && (step < taken)) begin
      return table_entry[(step<FTD_N_W'(SLOTS))?step : '0];
    end
    return step;
  endfunction

  logic [FTD_ENG_JOIN_COUNT_W-1:0] join_count;
  logic [1:0] join_read;

  logic [2:0] join_end;
  logic [1:0] join_write;

  assign join_count = u_engine.g_radix2.u_engine_join.u_join.count_q;
  assign join_read = u_engine.g_radix2.u_engine_join.u_join.read_ptr;
  assign join_end = {1'b0, join_read} + {1'b0, join_count};
  assign join_write = 2'((join_end >= 3'(FTD_ENG_JOIN_DEPTH)) ? join_end - 3'(FTD_ENG_JOIN_DEPTH) : join_end);

  always @(*) begin
    if (rst_n) begin
      // Stream of engine 0 against the table
      if (stream_active) begin
        assert (taken <= N_VALUE);
        assert (stream_word == words_held + FTD_PI_ADDR_W'(current_s1) + FTD_PI_ADDR_W'(current_s2));
        assert (u_pi.g_stream[0].u_stream.fetch_more == (stream_word <= LAST_WORD));
        assert (stream_slot == ((taken == N_VALUE) ? '0 : taken[FTD_PI_SLOT_W-1:0]));
        if (stream_count != '0) begin
          assert (stream_head[ENTRY_LAST] == (words_done == LAST_WORD));
          assert (stream_head[ENTRY_ERR] || (stream_head[FTD_PI_DATA_W-1:0] == head_word));
        end
        if (stream_count == 2'd2) begin
          assert (stream_next[ENTRY_LAST] == (words_done + 1'b1 == LAST_WORD));
          assert (stream_next[ENTRY_ERR] || (stream_next[FTD_PI_DATA_W-1:0] == next_word));
        end
        if (current_s2) begin
          assert (u_pi.last_s2 == (words_held == LAST_WORD));
          assert (u_pi.data_s2 == fetched_word);
        end
        if (current_s1) begin
          assert (ram_word == words_held + FTD_PI_ADDR_W'(current_s2));
          assert (u_pi.last_s1 == (ram_word == LAST_WORD));
        end
        if (addr_valid[0] && !addr_err[0] && (taken < N_VALUE)) begin
          assert (addr_data[FTD_PI_ENTRY_W-1:0] == table_entry[(taken<FTD_N_W'(SLOTS))?taken : '0]);
        end
      end

      // Half against the sequencer and the output stage
      assert (half_running == ((u_engine.u_seq.state == FTD_SEQ_HALF) && !half_start));
      if (half_start) begin
        assert (u_engine.u_seq.state == FTD_SEQ_HALF);
      end
      if (half_done) begin
        assert (half_running);
      end
      if (half_running && u_engine.u_llr.done_sent) begin
        assert (half_done);
      end
      if (!half_running) begin
        assert (!u_engine.u_llr.ext_final || u_engine.u_llr.done_sent);
        assert ((steps_issued == steps_in) && (steps_in == steps_out) && (steps_out == steps_ended));
        assert ((join_count == '0) && !u_engine.ftd_eng_join_valid_s1);
      end
      assert (u_engine.u_seq.state <= FTD_SEQ_DONE);
      assert ((steps_issued <= N_VALUE) && (steps_in <= steps_issued) && (steps_out <= steps_in));

      // Stream position against the half
      if ((u_engine.u_seq.state == FTD_SEQ_COPY || u_engine.u_seq.state == FTD_SEQ_TERM) && !engine_restart) begin
        assert (stream_active && (taken == '0));
      end
      if (!half_c2 && !u_engine.u_seq.last_half &&
          (half_running || (u_engine.u_seq.state == FTD_SEQ_DECIDE))) begin
        assert (stream_active && (taken == '0));
      end
      if (half_running && half_c2) begin
        assert (stream_active && (taken <= steps_issued));
        assert (abandoned || (taken == steps_issued));
      end

      // Steps in the join against the addresses they should carry
      assert (u_engine.g_radix2.u_engine_join.u_join.full_q == (join_count == 2'(FTD_ENG_JOIN_DEPTH)));
      assert (u_engine.g_radix2.u_engine_join.u_join.empty_q == (join_count == '0));
      assert (u_engine.g_radix2.u_engine_join.u_join.write_ptr == join_write);
      assert ((join_read < 2'(FTD_ENG_JOIN_DEPTH)) && (join_count <= 2'(FTD_ENG_JOIN_DEPTH)));
      assert (steps_issued == steps_in + FTD_N_W'(join_count) + FTD_N_W'(u_engine.ftd_eng_join_valid_s1));
      if (u_engine.ftd_eng_join_valid_s1) begin
        assert (u_engine.ftd_eng_join_addr_s1 == step_address(steps_issued - 1'b1));
      end

      // Watched address on each side of the core
      if (half_running && !half_c2) begin
        assert (watched_read == (steps_issued > watched));
      end
      if (half_running && half_c2) begin
        assert (watched_read == (taken > watched_slot));
      end
      if (steps_out != '0) begin
        assert (steps_in == N_VALUE);
      end
      assert ((steps_written <= steps_ended) && (steps_ended <= steps_out));
      if (!abandoned) begin
        assert (steps_written == steps_ended);
      end
      if (half_running && u_engine.u_llr.ext_final) begin
        assert (steps_ended == N_VALUE);
      end
      if (half_running) begin
        assert (watched_written == (!abandoned && (steps_written > N_VALUE - 1'b1 - watched_position)));
      end
      if (abandoned) begin
        assert (steps_written == '0);
      end
      if (half_running && !abandoned && u_engine.u_llr.ext_final) begin
        assert (steps_written == N_VALUE);
      end
    end
  end

  // Steps held by the core
  for (genvar step = 0; step < N; step++) begin : g_core
    always @(*) begin
      if (rst_n && half_running && (FTD_N_W'(step) < steps_in)) begin
        assert (core_addr[step] == step_address(FTD_N_W'(step)));
      end
    end
  end

  // Both streams keep their pointers within the table
  logic settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  for (genvar engine = 0; engine < 2; engine++) begin : g_streams
    logic own_early;
    logic own_late;

    assign own_early = u_pi.read_s1 && !u_pi.csr_s1 && (u_pi.engine_s1 == 1'(engine));
    assign own_late  = u_pi.read_s2 && !u_pi.csr_s2 && (u_pi.engine_s2 == 1'(engine));

    always @(*) begin
      if (rst_n) begin
        assert (u_pi.g_stream[engine].u_stream.inflight ==
                FTD_PI_INFLIGHT_W'(own_early) + FTD_PI_INFLIGHT_W'(own_late));
        assert (u_pi.g_stream[engine].u_stream.count + u_pi.g_stream[engine].u_stream.inflight <= 2'd2);
        assert (u_pi.g_stream[engine].u_stream.write_ptr ==
                (u_pi.g_stream[engine].u_stream.read_ptr ^ u_pi.g_stream[engine].u_stream.count[0]));
        assert (u_pi.g_stream[engine].u_stream.code_slot == 1'b0);
        assert (u_pi.g_stream[engine].u_stream.word_index <= LAST_WORD + 1'b1);
        if (u_pi.g_stream[engine].u_stream.fetch_more) begin
          assert (u_pi.g_stream[engine].u_stream.word_index <= LAST_WORD);
        end
        if (own_early) begin
          assert (FTD_PI_EPOCH_W'(u_pi.g_stream[engine].u_stream.epoch - u_pi.epoch_s1) <= 2'd1);
        end
        if (own_late) begin
          assert (FTD_PI_EPOCH_W'(u_pi.g_stream[engine].u_stream.epoch - u_pi.epoch_s2) <= 2'd2);
        end
      end
      if (settled) begin
        assert ({u_pi.g_region[0].last_word, u_pi.g_region[0].last_position} == N_VALUE - 1'b1);
        assert ({u_pi.g_region[1].last_word, u_pi.g_region[1].last_position} == N_VALUE - 1'b1);
      end
    end
  end

  for (genvar position = 0; position < FTD_ENG_JOIN_DEPTH; position++) begin : g_join
    logic [2:0] place;
    logic [1:0] entry;

    assign place = {1'b0, join_read} + 3'(position);
    assign entry = 2'((place >= 3'(FTD_ENG_JOIN_DEPTH)) ? place - 3'(FTD_ENG_JOIN_DEPTH) : place);

    always @(*) begin
      if (rst_n && (position < join_count)) begin
        assert (u_engine.g_radix2.u_engine_join.u_join.entries[entry][FTD_N_W-1:0] ==
                step_address(steps_in + FTD_N_W'(position)));
      end
    end
  end

  // Steps in the output stage, youngest first
  // Stage 0 follows the core, stages 1 to 6 are the lambda trees and stages
  // 7 to 10 the extrinsic pipeline, whose last stage is the RAM write.
  localparam int STAGES = 11;
  localparam int LAMBDA_STAGES = 7;
  localparam int SIDE_W = 1 + 2 * FTD_N_W + FTD_EXT_W + FTD_LLR_W + 4;
  localparam int SIDE_ADDR = FTD_EXT_W + FTD_LLR_W + 4;
  localparam int TAG_W = 1 + FTD_N_W;

  logic [ STAGES-1:0] stage_valid;
  logic [ STAGES-1:0] stage_last;
  logic [FTD_N_W-1:0] stage_addr  [  STAGES];
  logic [FTD_N_W-1:0] stage_older [STAGES+1];

  assign stage_valid[0] = u_engine.u_llr.u_lambda.valid_s0;
  assign stage_last[0]  = u_engine.u_llr.u_lambda.last_s0;
  assign stage_addr[0]  = u_engine.u_llr.u_lambda.addr_s0;

  for (genvar stage = 1; stage < LAMBDA_STAGES; stage++) begin : g_lambda_stage
    assign stage_valid[stage] = u_engine.u_llr.u_lambda.valid_pipe[stage];
    assign stage_last[stage] = u_engine.u_llr.u_lambda.side_pipe[SIDE_W*(stage-1)+SIDE_W-1];
    assign stage_addr[stage] = u_engine.u_llr.u_lambda.side_pipe[SIDE_W*(stage-1)+SIDE_ADDR+:FTD_N_W];
  end

  for (genvar stage = LAMBDA_STAGES; stage < STAGES; stage++) begin : g_ext_stage
    assign stage_valid[stage] = u_engine.u_llr.u_ext.valid_pipe[stage];
    assign stage_last[stage]  = u_engine.u_llr.u_ext.tag_pipe[TAG_W*(stage-LAMBDA_STAGES)+FTD_N_W];
    assign stage_addr[stage]  = u_engine.u_llr.u_ext.tag_pipe[TAG_W*(stage-LAMBDA_STAGES)+:FTD_N_W];
  end

  assign stage_older[STAGES] = '0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [FTD_N_W-1:0] index;

    assign stage_older[stage] = stage_older[stage+1] + ((stage + 1 < STAGES) ? FTD_N_W'(stage_valid[(stage+1)%STAGES]) : '0);
    assign index = steps_ended + stage_older[stage];

    always @(*) begin
      if (rst_n && stage_valid[stage]) begin
        assert (half_running && (index < steps_out));
        assert (stage_last[stage] == (index == N_VALUE - 1'b1));
        assert (stage_addr[stage] == step_address(N_VALUE - 1'b1 - index));
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (steps_out == steps_ended + stage_older[0] + FTD_N_W'(stage_valid[0]));
    end
  end

  // Reach the end of a whole half, and of an abandoned one
  always @(posedge clk) begin
    if (rst_n) begin
      cover (half_done && half_c2 && !abandoned && watched_written);
      cover (half_done && abandoned);
    end
  end

endmodule
