// Output stage full proof

module ftd_out_full_formal (
    input logic clk,
    input logic rst_n,
    input logic ctx_valid,
    input logic ctx_bank,
    input logic drop_valid,
    input logic done,
    input logic done_bank,
    input logic done_table,
    input logic done_slot,
    input logic [31:0] dec_data,
    input logic [7:0] watched_choice,
    input logic tready
);

  localparam int RUN_W = 17;
  localparam int RUN_LIMIT = 31;
  localparam int SEQ_CHECK_W = 8;
  localparam int RECORD_MAX = 2;
  localparam logic [RUN_W-1:0] RUN_FULL = {RUN_W{1'b1}};
  localparam logic [13:0] N = 14'd40;
  localparam int HDR_WORDS = 6;
  localparam int PAYLOAD_WORDS = 2;
  localparam int TOKEN_DEPTH = 7;
  localparam int RUN_DEPTH = 4;
  localparam int EGRESS_DEPTH = 4;
  localparam int SUMMARY_DEPTH = 2;
  localparam int LIST_MAX = TOKEN_DEPTH + 1;
  localparam int WORDS_MAX = EGRESS_DEPTH + 2;
  localparam int CTX_TIME_LSB = 16 + 6 + 5;
  localparam int CTX_W = 64 + CTX_TIME_LSB;

  // Tag every frame with its sequence number in the upper time word
  // Only the watched frame has time bit 0 set, which identifies its record.
  logic [SEQ_CHECK_W-1:0] handed;
  logic [SEQ_CHECK_W-1:0] watched;
  logic [63:0] mark_time;
  logic [3:0] done_reason;

  assign mark_time   = {32'(handed), 31'd0, handed == watched};
  assign done_reason = done_table ? 4'd5 : 4'd0;

  logic [9:0] dec_addr;
  logic dec_bank;
  logic release_pulse;
  logic release_bank;
  logic tvalid;
  logic [31:0] tdata;
  logic tlast;
  logic [31:0] out_seq;
  logic frame_left;
  logic [5:0] frame_iter;
  logic frame_slot;
  logic crc_fail;
  logic drop_left;
  logic [15:0] drop_count;
  logic out_idle;

  ftd_out #(
      .ENGINES(1),
      .RUN_W(RUN_W),
      .RECORD_MAX(RECORD_MAX)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n({N, N}),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(1'b1),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_time(mark_time),
      .ftd_ctl_ctx_snr(16'd0),
      .ftd_ctl_ctx_slip(8'd0),
      .ftd_ctl_ctx_flags(8'd0),
      .ftd_ring_drop_valid(drop_valid),
      .ftd_ring_drop_time(mark_time),
      .ftd_eng_done(done),
      .ftd_eng_done_bank(done_bank),
      .ftd_eng_done_iter(6'd1),
      .ftd_eng_done_bound(6'd2),
      .ftd_eng_done_reason(done_reason),
      .ftd_eng_done_crc(2'd0),
      .ftd_eng_done_errors(16'd0),
      .ftd_eng_done_slot(done_slot),
      .ftd_out_dec_addr(dec_addr),
      .ftd_out_dec_bank(dec_bank),
      .ftd_eng_dec_data(dec_data),
      .ftd_out_release(release_pulse),
      .ftd_out_release_bank(release_bank),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata(tdata),
      .m_axis_tlast(tlast),
      .ftd_out_seq(out_seq),
      .ftd_out_frame_left(frame_left),
      .ftd_out_frame_iter(frame_iter),
      .ftd_out_frame_slot(frame_slot),
      .ftd_out_crc_fail(crc_fail),
      .ftd_out_drop_left(drop_left),
      .ftd_out_drop_count(drop_count),
      .ftd_out_idle(out_idle)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Take the watched number in the reset cycle and hold it
  // read_slang drops the anyconst attribute, so the number comes from an
  // input instead.
  logic [SEQ_CHECK_W-1:0] watched_number;

  always @(posedge clk) begin
    if (!started) begin
      watched_number <= watched_choice;
    end
  end

  assign watched = watched_number;

  logic [1:0] held;
  logic [1:0] finished;
  logic [RUN_W-1:0] drops_in_row;
  logic watched_handed;
  logic watched_drop;
  logic watched_seen;

  // Engines and ring keep to their side of the interface
  always @(*) begin
    if (!rst_n) begin
      assume (!ctx_valid && !drop_valid && !done);
    end
    assume (!(ctx_valid && drop_valid));
    if (ctx_valid) begin
      assume (!held[ctx_bank]);
    end
    if (done) begin
      assume (held[done_bank] && !finished[done_bank]);
    end
    if (drop_valid) begin
      assume ((drops_in_row != RUN_FULL) && (drops_in_row < RUN_W'(RUN_LIMIT)));
    end
  end

  // Number the frames handed over
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed <= '0;
      held <= 2'b00;
      finished <= 2'b00;
      drops_in_row <= '0;
    end else begin
      if (ctx_valid || drop_valid) begin
        handed <= handed + 1'b1;
      end
      drops_in_row <= ctx_valid ? '0 : drops_in_row + RUN_W'(drop_valid);
      for (int bank = 0; bank < 2; bank++) begin
        if (release_pulse && (release_bank == bank[0])) begin
          held[bank] <= 1'b0;
          finished[bank] <= 1'b0;
        end
        if (ctx_valid && (ctx_bank == bank[0])) begin
          held[bank] <= 1'b1;
        end
        if (done && (done_bank == bank[0])) begin
          finished[bank] <= 1'b1;
        end
      end
    end
  end

  // Parse the egress
  logic beat;
  logic [8:0] word_index;
  logic record_drop;
  logic [15:0] record_count;
  logic [SEQ_CHECK_W-1:0] record_seq;
  logic [SEQ_CHECK_W-1:0] expected_seq;
  logic [SEQ_CHECK_W-1:0] seq_word;
  logic [SEQ_CHECK_W-1:0] span;
  logic covers_watched;

  assign beat = tvalid && tready;
  assign seq_word = tdata[SEQ_CHECK_W-1:0];
  assign span = record_drop ? SEQ_CHECK_W'(record_count) : SEQ_CHECK_W'(1);
  assign covers_watched = (watched - seq_word) < span;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index   <= 9'd0;
      record_drop  <= 1'b0;
      record_count <= 16'd0;
      record_seq   <= '0;
      expected_seq <= '0;
    end else if (beat) begin
      word_index <= tlast ? 9'd0 : word_index + 9'd1;
      if (word_index == 9'd0) begin
        record_drop  <= tdata[31:28] == 4'd2;
        record_count <= tdata[15:0];
      end
      if (word_index == 9'd1) begin
        record_seq   <= seq_word;
        expected_seq <= seq_word + span;
      end
    end
  end

  // Follow the watched number
  // The watch starts again when the number comes round after 2^32 frames,
  // by which time its earlier record has long left.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_handed <= 1'b0;
      watched_drop   <= 1'b0;
      watched_seen   <= 1'b0;
    end else if ((ctx_valid || drop_valid) && (handed == watched)) begin
      watched_handed <= 1'b1;
      watched_drop   <= drop_valid;
      watched_seen   <= 1'b0;
    end else if (beat && (word_index == 9'd1) && covers_watched) begin
      watched_seen <= 1'b1;
    end
  end

  // Check the records
  always @(*) begin
    if (rst_n && beat && (word_index == 9'd0)) begin
      assert ((tdata[31:28] == 4'd1) ||
              ((tdata[31:28] == 4'd2) && (tdata[15:0] != 16'd0) && (tdata[15:0] <= 16'(RECORD_MAX))));
    end
    if (rst_n && beat && (word_index == 9'd1)) begin
      assert (seq_word == expected_seq);
      if (covers_watched) begin
        assert (watched_handed && !watched_seen && (watched_drop == record_drop));
      end
    end
    if (rst_n && beat && (word_index == 9'd2) && !record_drop) begin
      assert (tdata[0] == (record_seq == watched));
    end
    if (rst_n && beat && (word_index == 9'd3) && !record_drop) begin
      assert (tdata == 32'(record_seq));
    end
    if (rst_n && out_idle && !ctx_valid && !drop_valid) begin
      assert (expected_seq == handed);
      assert (!watched_handed || watched_seen);
    end
  end

  // Reach a whole frame record and a split run
  logic last_full_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_full_drop <= 1'b0;
    end else if (beat && (word_index == 9'd1)) begin
      last_full_drop <= record_drop && (record_count == 16'(RECORD_MAX));
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (beat && tlast && !record_drop && (word_index == 9'd7));
      cover (beat && (word_index == 9'd1) && record_drop && last_full_drop);
    end
  end

  // Egress holds under backpressure
  logic held_beat = 1'b0;
  logic [32:0] held_word;

  always @(posedge clk) begin
    held_beat <= rst_n && tvalid && !tready;
    held_word <= {tlast, tdata};
  end

  always @(*) begin
    if (rst_n && held_beat) begin
      assert (tvalid && ({tlast, tdata} == held_word));
    end
  end

  // Invariants for induction
  // Each output word carries, in the proof only, its place in its record and
  // the record's sequence number, span and kind. With these, every record,
  // token, run and bank of the stage is tied to the numbers handed over.
  typedef struct packed {
    logic [9:0] index;
    logic [9:0] length;
    logic drop;
    logic [15:0] span;
    logic [SEQ_CHECK_W-1:0] seq;
  } word_info_t;

  // Describe the next word of the record sequencer
  word_info_t pending;
  logic sequencer_busy;

  assign sequencer_busy = u_out.state != 2'd0;
  assign pending.index = (u_out.state == 2'd1) ? 10'(u_out.hdr_index) : 10'(HDR_WORDS) + 10'(u_out.pay_index);
  assign pending.length = 10'(HDR_WORDS) + 10'(u_out.pay_words);
  assign pending.drop = !u_out.rec_frame;
  assign pending.span = u_out.rec_frame ? 16'd1 : u_out.hdr_word0[15:0];
  assign pending.seq = SEQ_CHECK_W'(u_out.hdr_seq);

  // Shadow the word stage and the egress queue
  word_info_t stage_info;
  word_info_t egress_info[EGRESS_DEPTH];

  always @(posedge clk) begin
    if (u_out.issue_header || u_out.issue_payload) begin
      stage_info <= pending;
    end
    if (u_out.u_egress.push) begin
      egress_info[u_out.u_egress.write_ptr] <= stage_info;
    end
  end

  // Next sequence number the stage will give
  logic [SEQ_CHECK_W-1:0] next_seq;

  assign next_seq = SEQ_CHECK_W'(u_out.start_seq);

  function automatic logic is_last(word_info_t info);
    return info.index == info.length - 10'd1;
  endfunction

  function automatic logic [SEQ_CHECK_W-1:0] seq_after(word_info_t info);
    return info.seq + SEQ_CHECK_W'(info.span);
  endfunction

  function automatic logic info_ok(word_info_t info);
    if (info.index >= info.length) return 1'b0;
    if (info.drop) begin
      return (info.length == 10'(HDR_WORDS)) && (info.span != 16'd0) && (info.span <= 16'(RECORD_MAX));
    end
    return (info.span == 16'd1) &&
        ((info.length == 10'(HDR_WORDS)) || (info.length == 10'(HDR_WORDS + PAYLOAD_WORDS)));
  endfunction

  function automatic logic header_ok(word_info_t info, logic [31:0] data, logic [SEQ_CHECK_W-1:0] mark);
    case (info.index)
      10'd0: return (data[31:28] == (info.drop ? 4'd2 : 4'd1)) && (!info.drop || (data[15:0] == info.span));
      10'd1: return SEQ_CHECK_W'(data) == info.seq;
      10'd2: return info.drop || (data == {31'd0, info.seq == mark});
      10'd3: return info.drop || (data == 32'(info.seq));
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic follows(word_info_t earlier, word_info_t later);
    if (is_last(earlier)) begin
      return (later.index == 10'd0) && (later.seq == seq_after(earlier));
    end
    return (later.index == earlier.index + 10'd1) && (later.seq == earlier.seq) && (later.span == earlier.span) &&
        (later.drop == earlier.drop) && (later.length == earlier.length);
  endfunction

  function automatic logic watch_ok(logic [SEQ_CHECK_W-1:0] start, logic [SEQ_CHECK_W-1:0] count, logic drop,
                                    logic [SEQ_CHECK_W-1:0] mark, logic handed_flag, logic seen_flag,
                                    logic drop_flag);
    return ((mark - start) >= count) || (handed_flag && !seen_flag && (drop_flag == drop));
  endfunction

  // Each record's summary entry gives its kind and span
  function automatic logic summary_matches(logic [24:0] summary, word_info_t info);
    return (summary[24] == !info.drop) && (!info.drop || (summary[15:0] == info.span));
  endfunction

  // Walk the output words in order: egress queue, word stage, sequencer
  logic [2:0] egress_count;
  logic [1:0] egress_read;
  logic [WORDS_MAX-1:0] word_valid;
  word_info_t word_list[WORDS_MAX];
  logic [WORDS_MAX-1:0] word_data_ok;
  logic words_chain_ok;
  logic words_head_ok;
  logic words_tail_ok;
  logic words_watch_ok;
  logic [2:0] records_open;
  logic summary_ok;

  assign egress_count = u_out.u_egress.count_q;
  assign egress_read  = u_out.u_egress.read_ptr;

  always @(*) begin
    word_info_t earlier;
    logic have_before;
    logic [32:0] entry;
    logic [1:0] slot;
    logic summary_place;

    for (int position = 0; position < WORDS_MAX; position++) begin
      word_valid[position] = 1'b0;
      word_list[position] = '0;
      word_data_ok[position] = 1'b1;
    end

    // Egress entries, oldest first
    for (int position = 0; position < EGRESS_DEPTH; position++) begin
      slot = egress_read + 2'(position);
      entry = u_out.u_egress.entries[slot];
      word_valid[position] = 3'(position) < egress_count;
      word_list[position] = egress_info[slot];
      word_data_ok[position] = info_ok(egress_info[slot]) && (entry[32] == is_last(egress_info[slot])) &&
          ((egress_info[slot].index >= 10'(HDR_WORDS)) || header_ok(egress_info[slot], entry[31:0], watched));
    end

    // Word stage
    word_valid[EGRESS_DEPTH] = u_out.word_valid_s1;
    word_list[EGRESS_DEPTH] = stage_info;
    word_data_ok[EGRESS_DEPTH] = info_ok(stage_info) && (u_out.word_last_s1 == is_last(stage_info)) &&
        (u_out.word_payload_s1 == (stage_info.index >= 10'(HDR_WORDS))) &&
        (u_out.word_tail_s1 == ((stage_info.index >= 10'(HDR_WORDS)) && is_last(stage_info))) &&
        (u_out.word_release_s1 == (!stage_info.drop && is_last(stage_info))) &&
        ((stage_info.index >= 10'(HDR_WORDS)) || header_ok(stage_info, u_out.word_header_s1, watched));

    // Sequencer
    word_valid[EGRESS_DEPTH+1] = sequencer_busy;
    word_list[EGRESS_DEPTH+1] = pending;
    word_data_ok[EGRESS_DEPTH+1] = info_ok(pending);

    words_chain_ok = 1'b1;
    words_head_ok = 1'b1;
    words_watch_ok = 1'b1;
    summary_ok = 1'b1;
    records_open = 3'(sequencer_busy);
    summary_place = u_out.u_summary.read_ptr;
    have_before = 1'b0;
    earlier = '0;
    for (int position = 0; position < WORDS_MAX; position++) begin
      if (word_valid[position]) begin
        if (have_before) begin
          if (!follows(earlier, word_list[position])) words_chain_ok = 1'b0;
        end else begin
          if (word_index != word_list[position].index[8:0]) words_head_ok = 1'b0;
          if (word_list[position].index <= 10'd1) begin
            if (expected_seq != word_list[position].seq) words_head_ok = 1'b0;
          end else begin
            if (record_seq != word_list[position].seq) words_head_ok = 1'b0;
            if (expected_seq != seq_after(word_list[position])) words_head_ok = 1'b0;
          end
          if (word_list[position].index >= 10'd1) begin
            if (record_drop != word_list[position].drop) words_head_ok = 1'b0;
            if (word_list[position].drop && (record_count != word_list[position].span)) words_head_ok = 1'b0;
          end
        end
        if ((word_list[position].index <= 10'd1) &&
            !watch_ok(word_list[position].seq, SEQ_CHECK_W'(word_list[position].span), word_list[position].drop,
                      watched, watched_handed, watched_seen, watched_drop)) begin
          words_watch_ok = 1'b0;
        end
        if ((position < WORDS_MAX - 1) && is_last(word_list[position])) begin
          records_open = records_open + 3'd1;
          if (!summary_matches(u_out.u_summary.entries[summary_place], word_list[position])) summary_ok = 1'b0;
          summary_place = summary_place + 1'b1;
        end
        have_before = 1'b1;
        earlier = word_list[position];
      end
    end

    // The sequencer's record ends where the next one begins
    if (sequencer_busy && !summary_matches(u_out.u_summary.entries[summary_place], pending)) begin
      summary_ok = 1'b0;
    end
    if (sequencer_busy) begin
      words_tail_ok = next_seq == seq_after(pending);
    end else if (have_before) begin
      words_tail_ok = is_last(earlier) && (next_seq == seq_after(earlier));
    end else begin
      words_tail_ok = (word_index == 9'd0) && (expected_seq == next_seq);
    end
  end

  // Walk the tokens in order: the held token, then the token queue
  logic [2:0] token_count;
  logic [2:0] token_read;
  logic [2:0] run_count;
  logic [1:0] run_read;
  logic [LIST_MAX-1:0] token_valid;
  logic [LIST_MAX-1:0] token_drop;
  logic [1:0] token_slot[LIST_MAX];
  logic tokens_chain_ok;
  logic tokens_slot_ok;
  logic tokens_run_ok;
  logic tokens_pair_ok;
  logic tokens_watch_ok;
  logic last_drop;
  logic [3:0] list_length;

  assign token_count = u_out.u_tokens.count_q;
  assign token_read  = u_out.u_tokens.read_ptr;
  assign run_count   = u_out.u_drops.u_runs.count_q;
  assign run_read    = u_out.u_drops.u_runs.read_ptr;

  always @(*) begin
    logic [2:0] slot;
    logic [1:0] run_slot;
    logic [2:0] token;
    logic [3:0] drops_before;
    logic [1:0] bank_uses[2];
    logic [SEQ_CHECK_W-1:0] expect_start;
    logic [SEQ_CHECK_W-1:0] base;
    logic [SEQ_CHECK_W-1:0] low;
    logic [SEQ_CHECK_W-1:0] high;
    logic [SEQ_CHECK_W-1:0] offset;
    logic [80:0] run_entry;
    logic previous_drop;
    logic [63:0] slot_time;

    // List the tokens
    token_valid[0] = u_out.next_valid;
    token_drop[0] = u_out.next_is_drop;
    token_slot[0] = u_out.next_slot;
    for (int position = 0; position < TOKEN_DEPTH; position++) begin
      slot = 3'((4'(token_read) + 4'(position) >= 4'(TOKEN_DEPTH)) ? 4'(token_read) + 4'(position) - 4'(TOKEN_DEPTH) :
          4'(token_read) + 4'(position));
      token = u_out.u_tokens.entries[slot];
      token_valid[position+1] = 3'(position) < token_count;
      token_drop[position+1] = token[2];
      token_slot[position+1] = token[1:0];
    end

    // Follow the sequence numbers along the tokens
    tokens_chain_ok = 1'b1;
    tokens_slot_ok = 1'b1;
    tokens_run_ok = 1'b1;
    tokens_pair_ok = 1'b1;
    tokens_watch_ok = 1'b1;
    bank_uses[0] = 2'd0;
    bank_uses[1] = 2'd0;
    drops_before = 4'd0;
    expect_start = next_seq;
    previous_drop = 1'b0;
    list_length = 4'd0;
    last_drop = 1'b0;
    for (int position = 0; position < LIST_MAX; position++) begin
      if (token_valid[position]) begin
        base = '0;
        low = '0;
        high = '0;
        if (token_drop[position]) begin
          if (drops_before < 4'(run_count)) begin
            run_slot = run_read + 2'(drops_before);
            run_entry = u_out.u_drops.u_runs.entries[run_slot];
            base = run_entry[RUN_W+32+:SEQ_CHECK_W];
            high = SEQ_CHECK_W'(run_entry[RUN_W-1:0]);
            if (run_entry[RUN_W-1:0] > RUN_W'(RUN_LIMIT)) tokens_run_ok = 1'b0;
            if (drops_before == 4'd0) begin
              low = SEQ_CHECK_W'(u_out.u_drops.run_sent);
            end
          end else if ((drops_before == 4'(run_count)) && u_out.open_valid) begin
            base = u_out.u_drops.open_time[32+:SEQ_CHECK_W];
            high = SEQ_CHECK_W'(u_out.u_drops.open_count);
            if (u_out.u_drops.open_count > RUN_W'(RUN_LIMIT)) tokens_run_ok = 1'b0;
          end else begin
            tokens_run_ok = 1'b0;
          end
          if (low >= high) tokens_run_ok = 1'b0;
          if (previous_drop && (list_length > 4'd1)) tokens_pair_ok = 1'b0;
          drops_before = drops_before + 4'd1;
        end else begin
          if (token_slot[position][1]) begin
            tokens_slot_ok = 1'b0;
          end else begin
            bank_uses[token_slot[position][0]] = bank_uses[token_slot[position][0]] + 2'd1;
          end
          slot_time = token_slot[position][0] ? u_out.slot_ctx[CTX_W+CTX_TIME_LSB+:64] :
              u_out.slot_ctx[CTX_TIME_LSB+:64];
          base = slot_time[32+:SEQ_CHECK_W];
          if (slot_time[63:32] != 32'(base)) tokens_slot_ok = 1'b0;
          high = SEQ_CHECK_W'(1);
        end

        // Runs are measured from their first frame to avoid sums that cancel
        if (base + low != expect_start) tokens_chain_ok = 1'b0;
        offset = watched - base;
        if ((offset >= low) && (offset < high) &&
            !(watched_handed && !watched_seen && (watched_drop == token_drop[position]))) begin
          tokens_watch_ok = 1'b0;
        end
        expect_start = base + high;
        previous_drop = token_drop[position];
        list_length = list_length + 4'd1;
        last_drop = token_drop[position];
      end
    end
    if (expect_start != handed) tokens_chain_ok = 1'b0;
    if (drops_before != 4'(run_count) + 4'(u_out.open_valid)) tokens_run_ok = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_uses[bank] != 2'(u_out.slot_ctx_valid[bank])) tokens_slot_ok = 1'b0;
    end
  end

  // Follow each bank from its context to its release
  logic [1:0] bank_in_sequencer;
  logic [1:0] bank_in_stage;
  logic [1:0] bank_releasing;

  always @(*) begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_in_sequencer[bank] = sequencer_busy && u_out.rec_frame && (u_out.rec_slot == 2'(bank));
      bank_in_stage[bank] = u_out.word_valid_s1 && u_out.word_release_s1 && (u_out.word_slot_s1 == 2'(bank));
      bank_releasing[bank] = release_pulse && (release_bank == bank[0]);
    end
  end

  // Check that every FIFO's flags and pointers agree with its count
  logic fifos_ok;

  always @(*) begin
    fifos_ok = 1'b1;
    if (u_out.u_tokens.count_q > 3'(TOKEN_DEPTH)) fifos_ok = 1'b0;
    if (u_out.u_tokens.read_ptr >= 3'(TOKEN_DEPTH)) fifos_ok = 1'b0;
    if (u_out.u_tokens.full_q != (u_out.u_tokens.count_q == 3'(TOKEN_DEPTH))) fifos_ok = 1'b0;
    if (u_out.u_tokens.empty_q != (u_out.u_tokens.count_q == 3'd0)) fifos_ok = 1'b0;
    if (4'(u_out.u_tokens.write_ptr) != ((4'(u_out.u_tokens.read_ptr) + 4'(u_out.u_tokens.count_q) >= 4'(TOKEN_DEPTH)) ?
        4'(u_out.u_tokens.read_ptr) + 4'(u_out.u_tokens.count_q) - 4'(TOKEN_DEPTH) :
        4'(u_out.u_tokens.read_ptr) + 4'(u_out.u_tokens.count_q))) fifos_ok = 1'b0;
    if (u_out.u_drops.u_runs.count_q > 3'(RUN_DEPTH)) fifos_ok = 1'b0;
    if (u_out.u_drops.u_runs.full_q != (u_out.u_drops.u_runs.count_q == 3'(RUN_DEPTH))) fifos_ok = 1'b0;
    if (u_out.u_drops.u_runs.empty_q != (u_out.u_drops.u_runs.count_q == 3'd0)) fifos_ok = 1'b0;
    if (u_out.u_drops.u_runs.write_ptr != u_out.u_drops.u_runs.read_ptr + 2'(u_out.u_drops.u_runs.count_q)) fifos_ok = 1'b0;
    if (u_out.u_egress.count_q > 3'(EGRESS_DEPTH)) fifos_ok = 1'b0;
    if (u_out.u_egress.full_q != (u_out.u_egress.count_q == 3'(EGRESS_DEPTH))) fifos_ok = 1'b0;
    if (u_out.u_egress.empty_q != (u_out.u_egress.count_q == 3'd0)) fifos_ok = 1'b0;
    if (u_out.u_egress.write_ptr != u_out.u_egress.read_ptr + 2'(u_out.u_egress.count_q)) fifos_ok = 1'b0;
    if (u_out.u_summary.count_q > 2'(SUMMARY_DEPTH)) fifos_ok = 1'b0;
    if (u_out.u_summary.full_q != (u_out.u_summary.count_q == 2'(SUMMARY_DEPTH))) fifos_ok = 1'b0;
    if (u_out.u_summary.empty_q != (u_out.u_summary.count_q == 2'd0)) fifos_ok = 1'b0;
    if (u_out.u_summary.write_ptr != u_out.u_summary.read_ptr + 1'(u_out.u_summary.count_q)) fifos_ok = 1'b0;
  end

  always @(*) begin
    if (rst_n) begin
      assert (fifos_ok);

      // Output words
      assert (&(word_data_ok | ~word_valid));
      assert (words_chain_ok);
      assert (words_head_ok);
      assert (words_tail_ok);
      assert (words_watch_ok);
      assert (u_out.u_summary.count_q == 2'(records_open));
      assert (summary_ok);

      // OUT_SEQ counts only records whose last word has been taken
      assert (SEQ_CHECK_W'(u_out.ftd_out_seq) == ((word_index >= 9'd2) ? record_seq : expected_seq));
      assert (egress_count + 3'(u_out.word_valid_s1) <= 3'(EGRESS_DEPTH));
      assert (u_out.state != 2'd3);
      assert (!u_out.word_release_s1 || u_out.word_valid_s1);
      assert (!u_out.word_valid_s1 || !u_out.word_release_s1 || !u_out.word_slot_s1[1]);

      // Sequencer
      if (sequencer_busy) begin
        assert (SEQ_CHECK_W'(u_out.start_seq) == seq_after(pending));
      end
      if (sequencer_busy) begin
        assert ((u_out.state != 2'd1) || (u_out.hdr_index <= 3'd5));
        assert ((u_out.state != 2'd2) || (u_out.pay_index < u_out.pay_words));
        assert (u_out.hdr_word0[31:28] == (u_out.rec_frame ? 4'd1 : 4'd2));
        assert (!u_out.rec_frame || (u_out.hdr_time == {32'(pending.seq), 31'd0, pending.seq == watched}));
        assert (!u_out.rec_frame || !u_out.rec_slot[1]);
      end

      // Tokens and runs
      assert (tokens_chain_ok);
      assert (tokens_slot_ok);
      assert (tokens_run_ok);
      assert (tokens_pair_ok);
      assert (tokens_watch_ok);
      assert (!u_out.open_valid || (list_length != 4'd0 && last_drop));
      assert (u_out.open_valid || !last_drop || (list_length == 4'd1));
      assert (u_out.next_valid || (token_count <= 3'd1));
      assert (!u_out.open_valid || ((u_out.u_drops.open_count != '0) && (u_out.u_drops.open_count <= drops_in_row)));
      assert ((u_out.u_drops.run_sent == '0) ||
              (u_out.next_valid && u_out.next_is_drop && u_out.run_valid && (u_out.u_drops.run_sent < u_out.u_drops.run_frames)));
      assert (!u_out.u_drops.close_due ||
              (!sequencer_busy && u_out.next_valid && u_out.next_is_drop && (!u_out.open_valid || (run_count == 3'd0))));

      // Banks
      for (int bank = 0; bank < 2; bank++) begin
        assert (!u_out.slot_ctx_valid[bank] || held[bank]);
        assert (!u_out.slot_done[bank] || u_out.slot_ctx_valid[bank]);
        assert (!u_out.slot_ctx_valid[bank] || (u_out.slot_done[bank] == finished[bank]));
        assert (held[bank] || !finished[bank]);
        assert (!held[bank] || u_out.slot_ctx_valid[bank] ||
                (finished[bank] && ((2'(bank_in_sequencer[bank]) + 2'(bank_in_stage[bank]) + 2'(bank_releasing[bank])) == 2'd1)));
        assert (!(bank_in_sequencer[bank] || bank_in_stage[bank] || bank_releasing[bank]) ||
                (held[bank] && !u_out.slot_ctx_valid[bank]));
        assert (!u_out.slot_ctx_valid[bank] ||
                (u_out.slot_ctx[bank*CTX_W+CTX_TIME_LSB+:32] ==
                 {31'd0, u_out.slot_ctx[bank*CTX_W+CTX_TIME_LSB+32+:SEQ_CHECK_W] == watched}));
      end

      // Watched number
      assert (!(watched_handed && !watched_seen) || ((watched - expected_seq) < (handed - expected_seq)));
    end
  end

endmodule
