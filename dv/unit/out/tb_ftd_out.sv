// Output stage testbench

module tb_ftd_out;

  parameter int ENGINES = 4;

  localparam int DEC_WORDS = 279;
  localparam int REASON_TABLE = 5;
  localparam int CRC_FAIL = 2;
  localparam int COUNT_MAX = 65535;
  localparam int RUN_QUEUE = 2 * ENGINES + 2;
  localparam int LONG_RUN = (RUN_QUEUE + 2) * COUNT_MAX + 5000;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam longint IDLE_WAIT = 400000;
  localparam longint SEQ_LAG = 8;
  localparam int HOLD_CYCLES = 3000;
  localparam int HOLD_DROPS = 5;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // Stimulus into the output stage
  logic [13:0] slot_n[2];
  logic [27:0] csr_n;
  logic ctx_valid;
  logic [ENGINES-1:0] ctx_engine;
  logic ctx_bank;
  logic [63:0] ctx_time;
  logic [15:0] ctx_snr;
  logic [7:0] ctx_slip;
  logic [7:0] ctx_flags;
  logic ctx_slot;
  logic drop_valid;
  logic [63:0] drop_time;
  logic [ENGINES-1:0] done;
  logic [ENGINES-1:0] done_bank;
  logic [ENGINES*6-1:0] done_iter;
  logic [ENGINES*6-1:0] done_bound;
  logic [ENGINES*4-1:0] done_reason;
  logic [ENGINES*2-1:0] done_crc;
  logic [ENGINES*16-1:0] done_errors;
  logic [ENGINES-1:0] done_slot;
  logic [ENGINES*32-1:0] dec_data;
  logic tready;

  // Output stage outputs
  logic [ENGINES*10-1:0] dec_addr;
  logic [ENGINES-1:0] dec_bank;
  logic [ENGINES-1:0] release_pulse;
  logic [ENGINES-1:0] release_bank;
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

  assign csr_n = {slot_n[1], slot_n[0]};

  ftd_out #(
      .ENGINES(ENGINES)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(csr_n),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(ctx_engine),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_time(ctx_time),
      .ftd_ctl_ctx_snr(ctx_snr),
      .ftd_ctl_ctx_slip(ctx_slip),
      .ftd_ctl_ctx_flags(ctx_flags),
      .ftd_ring_drop_valid(drop_valid),
      .ftd_ring_drop_time(drop_time),
      .ftd_eng_done(done),
      .ftd_eng_done_bank(done_bank),
      .ftd_eng_done_iter(done_iter),
      .ftd_eng_done_bound(done_bound),
      .ftd_eng_done_reason(done_reason),
      .ftd_eng_done_crc(done_crc),
      .ftd_eng_done_errors(done_errors),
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

  ftd_plumb_sva #(
      .ENGINES(ENGINES),
      .LANES(1),
      .RING_CHECKS(1'b0),
      .OUT_CHECKS(1'b1)
  ) u_plumb_sva (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_llr_valid(1'b0),
      .ftd_in_flush_done(1'b0),
      .ftd_in_llr_index('0),
      .ftd_sync_desc_valid(1'b0),
      .ftd_sync_desc_start('0),
      .ftd_sync_desc_seq('0),
      .ftd_sync_desc_time('0),
      .ftd_sync_desc_slip('0),
      .ftd_sync_desc_flags('0),
      .ftd_sync_desc_slot(1'b0),
      .ftd_csr_cw_len('0),
      .ftd_csr_n(csr_n),
      .ftd_csr_iter_max({6'd32, 6'd32}),
      .ftd_eng_free('0),
      .ftd_ctl_assign(1'b0),
      .ftd_ctl_assign_engine('0),
      .ftd_ctl_bound('0),
      .ftd_ctl_slot(1'b0),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(ctx_engine),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_slot(ctx_slot),
      .ftd_ring_head_time('0),
      .ftd_ring_head_slot(1'b0),
      .ftd_ring_drop_valid(drop_valid),
      .ftd_ring_drop_slot(1'b0),
      .ftd_ring_copy_valid(1'b0),
      .ftd_ring_copy_first(1'b0),
      .ftd_ring_copy_last(1'b0),
      .ftd_ring_copy_engine('0),
      .ftd_ring_idle(1'b1),
      .ring_stage_valid(1'b0),
      .ring_push_valid(1'b0),
      .ring_push_ready(1'b1),
      .ring_head_valid(1'b0),
      .ring_queue_count('0),
      .ring_pop(1'b0),
      .ftd_eng_done(done),
      .ftd_eng_done_bank(done_bank),
      .ftd_eng_done_slot(done_slot),
      .ftd_out_release(release_pulse),
      .ftd_out_release_bank(release_bank),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata(tdata),
      .m_axis_tlast(tlast),
      .ftd_out_idle(out_idle),
      .out_token_push(u_out.token_push),
      .out_token_ready(u_out.token_ready),
      .out_run_push(u_out.u_drops.close_open),
      .out_run_ready(u_out.u_drops.run_ready),
      .out_run_pop(u_out.u_drops.run_pop),
      .out_run_valid(u_out.run_valid),
      .out_egress_push(u_out.word_valid_s1),
      .out_egress_ready(u_out.egress_ready),
      .out_slot_ctx_valid(u_out.slot_ctx_valid),
      .out_slot_done(u_out.slot_done)
  );

  // Random numbers independent of the simulator
  logic [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;
  `include "tb_random.svh"

  // Phase settings
  int event_percent;
  int drop_percent;
  int ready_percent;
  int stall_percent;
  int stall_min;
  int stall_max;
  int decode_min;
  int decode_max;
  int table_percent;
  bit source_enable;
  bit drops_only;
  int slot_percent;

  // Frames handed to the output, by sequence number
  bit f_drop[$];
  longint f_hand_cycle[$];
  logic [63:0] f_time[$];
  logic [15:0] f_snr[$];
  logic [7:0] f_slip[$];
  logic [7:0] f_flags[$];
  bit f_slot[$];
  int f_engine[$];
  bit f_bank[$];
  logic [5:0] f_iter[$];
  logic [5:0] f_bound[$];
  logic [3:0] f_reason[$];
  logic [1:0] f_crc[$];
  logic [15:0] f_errors[$];
  bit f_released[$];
  typedef logic [31:0] words_t[DEC_WORDS];
  words_t f_words[int unsigned];
  int unsigned handed;
  int unsigned next_record_seq;

  // Stub engines: two banks each, one frame decoding at a time
  int bank_seq[ENGINES][2];
  bit bank_full[ENGINES][2];
  bit bank_done[ENGINES][2];
  logic [31:0] bank_words[ENGINES][2][DEC_WORDS];
  bit bank_read[ENGINES][2][DEC_WORDS];
  int decode_queue[ENGINES][$];
  int decode_left[ENGINES];
  bit next_bank[ENGINES];

  // Egress capture
  logic [31:0] record[$];
  int unsigned stall_left;
  bit expect_frame_left;
  bit expect_drop_left;
  logic [5:0] expect_iter;
  bit expect_slot;
  bit expect_crc_fail;
  logic [15:0] expect_count;
  bit last_was_full_drop;
  logic [63:0] last_drop_time;
  bit hold_at_record_end;

  // OUT_SEQ model: the value after each record, by the cycle its last word was taken
  longint seq_taken_cycle[$];
  logic [31:0] seq_taken_value[$];
  logic [31:0] seq_settled;

  // Results
  int unsigned errors = 0;
  int unsigned frame_records;
  int unsigned drop_records;
  int unsigned coalesced_records;
  int unsigned saturated_records;
  int unsigned split_records;
  int unsigned table_records;
  int unsigned crc_fail_records;
  int unsigned words_out;
  int unsigned stall_cycles;
  int unsigned out_of_order_done;
  int unsigned overlapped_done;
  int unsigned max_count;
  int unsigned slot_records[2];

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int payload_words(input int unsigned seq);
    if (f_reason[seq] == 4'(REASON_TABLE)) begin
      return 0;
    end
    return (int'(slot_n[f_slot[seq]]) + 31) / 32;
  endfunction

  // Decision word as it must leave, bits past N cleared
  function automatic logic [31:0] expected_payload(input int unsigned seq, input int word);
    logic [31:0] value;
    int valid_bits;
    value = f_words[seq][word];
    valid_bits = int'(slot_n[f_slot[seq]]) - 32 * word;
    if (valid_bits < 32) begin
      value = value & ~(32'hffff_ffff >> valid_bits);
    end
    return value;
  endfunction

  // Clear the model after a reset
  task automatic clear_model();
    f_drop.delete();
    f_hand_cycle.delete();
    f_time.delete();
    f_snr.delete();
    f_slip.delete();
    f_flags.delete();
    f_slot.delete();
    f_engine.delete();
    f_bank.delete();
    f_iter.delete();
    f_bound.delete();
    f_reason.delete();
    f_crc.delete();
    f_errors.delete();
    f_released.delete();
    f_words.delete();
    handed = 0;
    next_record_seq = 0;
    record.delete();
    last_was_full_drop = 1'b0;
    seq_taken_cycle.delete();
    seq_taken_value.delete();
    seq_settled = 0;
    stall_left = 0;
    expect_frame_left = 1'b0;
    expect_drop_left = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int bank = 0; bank < 2; bank++) begin
        bank_full[engine][bank] = 1'b0;
        bank_done[engine][bank] = 1'b0;
        bank_seq[engine][bank]  = -1;
      end
      decode_queue[engine].delete();
      decode_left[engine] = 0;
      next_bank[engine]   = 1'b0;
    end
  endtask

  // Check a whole record against the frames it covers
  task automatic check_record();
    int unsigned seq;
    int unsigned span;
    seq = record[1];
    if (seq != next_record_seq) begin
      fail($sformatf("record for sequence %0d, expected %0d", seq, next_record_seq));
      next_record_seq = seq;
    end
    if (seq >= handed) begin
      fail($sformatf("record for sequence %0d, only %0d handed over", seq, handed));
      return;
    end
    if (record[0][31:28] == 4'd2) begin
      span = 32'(record[0][15:0]);
      drop_records++;
      if (span > 1) begin
        coalesced_records++;
      end
      if (span == COUNT_MAX) begin
        saturated_records++;
      end
      if (span > max_count) begin
        max_count = span;
      end
      if ((record.size() != 6) || (record[0] != {4'd2, 4'd6, 8'd0, 16'(span)}) || (record[4] != 0) ||
          (record[5] != 0)) begin
        fail($sformatf(
             "drop record for %0d: %0d words, word 0 %h, words 4 and 5 %h %h",
             seq,
             record.size(),
             record[0],
             record[4],
             record[5]
             ));
      end
      // A record split from a longer run repeats the run's time
      if (({record[3], record[2]} !== f_time[seq]) &&
          !(last_was_full_drop && ({record[3], record[2]} === last_drop_time))) begin
        fail($sformatf(
             "drop record for %0d: time %h, expected %h", seq, {record[3], record[2]}, f_time[seq]
             ));
      end
      if (last_was_full_drop && ({record[3], record[2]} === last_drop_time)) begin
        split_records++;
      end
      last_was_full_drop = span == COUNT_MAX;
      last_drop_time = {record[3], record[2]};
      if ((span == 0) || (seq + span > handed)) begin
        fail($sformatf("drop record for %0d covers %0d frames, %0d handed over", seq, span, handed
             ));
        span = 1;
      end
      for (int unsigned covered = seq; covered < seq + span; covered++) begin
        if (!f_drop[covered]) begin
          fail($sformatf("drop record for %0d covers frame %0d, which was not dropped", seq, covered
               ));
          break;
        end
      end
      expect_drop_left = 1'b1;
      expect_count = 16'(span);
    end else begin
      logic [31:0] word0;
      logic [31:0] word4;
      logic [31:0] word5;
      int words;
      span = 1;
      frame_records++;
      if (f_drop[seq]) begin
        fail($sformatf("frame record for %0d, which was dropped", seq));
        next_record_seq = seq + 1;
        return;
      end
      words = payload_words(seq);
      word0 = {4'd1, f_reason[seq], 3'b000, f_flags[seq][4:0], 2'b00, slot_n[f_slot[seq]]};
      word4 = {2'b00, f_iter[seq], 2'b00, f_bound[seq], f_errors[seq]};
      word5 = {f_snr[seq], f_slip[seq], 5'd0, f_slot[seq], f_crc[seq]};
      if (record.size() != 6 + words) begin
        fail($sformatf(
             "frame record for %0d has %0d words, expected %0d", seq, record.size(), 6 + words));
      end
      if (record[0] !== word0) begin
        fail($sformatf("frame record for %0d: word 0 %h, expected %h", seq, record[0], word0));
      end
      if ({record[3], record[2]} !== f_time[seq]) begin
        fail($sformatf(
             "frame record for %0d: time %h, expected %h", seq, {record[3], record[2]}, f_time[seq]
             ));
      end
      if (record[4] !== word4) begin
        fail($sformatf("frame record for %0d: word 4 %h, expected %h", seq, record[4], word4));
      end
      if (record[5] !== word5) begin
        fail($sformatf("frame record for %0d: word 5 %h, expected %h", seq, record[5], word5));
      end
      for (int word = 0; (word < words) && (6 + word < record.size()); word++) begin
        logic [31:0] expected;
        expected = expected_payload(seq, word);
        if (record[6+word] !== expected) begin
          fail($sformatf(
               "frame record for %0d: payload word %0d %h, expected %h",
               seq,
               word,
               record[6+word],
               expected
               ));
          break;
        end
      end
      if (!f_released[seq]) begin
        fail($sformatf("frame record for %0d left before its bank was released", seq));
      end
      if (f_reason[seq] == 4'(REASON_TABLE)) begin
        table_records++;
      end
      if (f_crc[seq] == 2'(CRC_FAIL)) begin
        crc_fail_records++;
      end
      f_words.delete(seq);
      last_was_full_drop = 1'b0;
      expect_frame_left = 1'b1;
      expect_iter = f_iter[seq];
      expect_slot = f_slot[seq];
      slot_records[f_slot[seq]]++;
      expect_crc_fail = f_crc[seq] == 2'(CRC_FAIL);
    end
    next_record_seq = seq + span;
  endtask

  // Hand the next frame to the output, as a context or a drop
  task automatic hand_over();
    int free_count;
    int choice;
    bit drop;
    logic [63:0] stamp;
    int engines_free[$];
    for (int engine = 0; engine < ENGINES; engine++) begin
      if ((decode_queue[engine].size() == 0) && decode_left[engine] == 0 &&
          (!bank_full[engine][0] || !bank_full[engine][1])) begin
        engines_free.push_back(engine);
      end
    end
    free_count = engines_free.size();
    drop = drops_only || chance(drop_percent) || (free_count == 0);
    stamp = {rand32(), rand32()};
    f_drop.push_back(drop);
    f_hand_cycle.push_back(cycle);
    f_time.push_back(stamp);
    f_snr.push_back(16'(rand32()));
    f_slip.push_back(8'(rand_range(-16, 16)));
    f_flags.push_back(8'(rand32() & 32'h1f));
    f_slot.push_back(chance(slot_percent));
    f_iter.push_back(6'd0);
    f_bound.push_back(6'd0);
    f_reason.push_back(4'd0);
    f_crc.push_back(2'd0);
    f_errors.push_back(16'd0);
    f_released.push_back(1'b0);
    if (drop) begin
      f_engine.push_back(-1);
      f_bank.push_back(1'b0);
      drop_valid <= 1'b1;
      drop_time  <= stamp;
    end else begin
      bit bank;
      choice = engines_free[rand_range(0, free_count-1)];
      bank   = bank_full[choice][next_bank[choice]] ? !next_bank[choice] : next_bank[choice];
      f_engine.push_back(choice);
      f_bank.push_back(bank);
      bank_full[choice][bank] = 1'b1;
      bank_done[choice][bank] = 1'b0;
      bank_seq[choice][bank]  = int'(f_drop.size() - 1);
      decode_queue[choice].push_back(int'(f_drop.size() - 1));
      decode_left[choice] = rand_range(decode_min, decode_max);
      next_bank[choice]   = !bank;
      ctx_valid <= 1'b1;
      ctx_engine <= ENGINES'(1) << choice;
      ctx_bank <= bank;
      ctx_time <= stamp;
      ctx_snr <= f_snr[$];
      ctx_slip <= f_slip[$];
      ctx_flags <= f_flags[$];
      ctx_slot <= f_slot[$];
    end
  endtask

  // Finish a decode: results and decision words into the bank
  task automatic finish_decode(input int engine);
    int seq;
    int bank;
    logic [5:0] frame_bound;
    seq = decode_queue[engine].pop_front();
    bank = int'(f_bank[seq]);
    frame_bound = 6'(rand_range(1, 32));
    f_bound[seq] = frame_bound;
    f_iter[seq] = 6'(rand_range(1, int'(frame_bound)));
    f_reason[seq] = chance(table_percent) ? 4'(REASON_TABLE) : 4'(rand_range(0, 4));
    f_crc[seq] = 2'(rand_range(0, 2));
    f_errors[seq] = 16'(rand32());
    for (int word = 0; word < DEC_WORDS; word++) begin
      bank_words[engine][bank][word] = rand32();
      bank_read[engine][bank][word]  = 1'b0;
    end
    f_words[32'(seq)] = bank_words[engine][bank];
    bank_done[engine][bank] = 1'b1;
    if ((seq > 0) && !f_drop[seq-1] && (f_iter[seq-1] == 6'd0)) begin
      out_of_order_done++;
    end
    if (bank_done[engine][1-bank]) begin
      overlapped_done++;
    end
    done[engine] <= 1'b1;
    done_bank[engine] <= bank[0];
    done_iter[6*engine+:6] <= f_iter[seq];
    done_bound[6*engine+:6] <= f_bound[seq];
    done_reason[4*engine+:4] <= f_reason[seq];
    done_crc[2*engine+:2] <= f_crc[seq];
    done_errors[16*engine+:16] <= f_errors[seq];
    done_slot[engine] <= f_slot[seq];
  endtask

  // Per-cycle model, checks and stimulus
  initial begin
    forever begin
      @(posedge clk);
      model_step();
    end
  end

  task automatic model_step();
    cycle = cycle + 1;
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      drop_valid <= 1'b0;
      done <= '0;
      tready <= 1'b0;
      if (tvalid) begin
        fail("egress valid during reset");
      end
      clear_model();
    end else begin

      // Count frames the output has taken
      if (ctx_valid || drop_valid) begin
        handed++;
      end

      // Record events follow the last word by one cycle
      if (frame_left != expect_frame_left) begin
        fail($sformatf("frame event %0b, expected %0b", frame_left, expect_frame_left));
      end else if (frame_left && ((frame_iter != expect_iter) || (crc_fail != expect_crc_fail) ||
                                  (frame_slot != expect_slot))) begin
        fail($sformatf(
             "frame event with %0d iterations, CRC fail %0b and slot %0b",
             frame_iter,
             crc_fail,
             frame_slot
             ));
      end
      if (!frame_left && crc_fail) begin
        fail("CRC fail event without a frame event");
      end
      if (drop_left != expect_drop_left) begin
        fail($sformatf("drop event %0b, expected %0b", drop_left, expect_drop_left));
      end else if (drop_left && (drop_count != expect_count)) begin
        fail($sformatf("drop event with count %0d, expected %0d", drop_count, expect_count));
      end
      expect_frame_left = 1'b0;
      expect_drop_left  = 1'b0;

      // Releases free a bank once every payload word is read
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (release_pulse[engine]) begin
          int bank;
          int seq;
          bank = int'(release_bank[engine]);
          seq  = bank_seq[engine][bank];
          if (!bank_done[engine][bank] || (seq < 0)) begin
            fail($sformatf(
                 "release of engine %0d bank %0d, which holds no finished frame", engine, bank));
          end else begin
            for (int word = 0; word < payload_words(32'(seq)); word++) begin
              if (!bank_read[engine][bank][word]) begin
                fail($sformatf("release of frame %0d before word %0d was read", seq, word));
                break;
              end
            end
            f_released[seq] = 1'b1;
            bank_full[engine][bank] = 1'b0;
            bank_done[engine][bank] = 1'b0;
            bank_seq[engine][bank] = -1;
          end
        end
      end

      // Engine decision reads, one cycle latency
      for (int engine = 0; engine < ENGINES; engine++) begin
        int address;
        int bank;
        address = int'(dec_addr[10*engine+:10]);
        bank = int'(dec_bank[engine]);
        if (address < DEC_WORDS) begin
          if (!bank_done[engine][bank]) begin
            fail($sformatf(
                 "engine %0d bank %0d read at %0d with no finished frame", engine, bank, address));
          end
          bank_read[engine][bank][address] = 1'b1;
          dec_data[32*engine+:32] <= bank_words[engine][bank][address];
        end else begin
          dec_data[32*engine+:32] <= rand32();
        end
      end

      // Check OUT_SEQ against the records taken 1 to 8 cycles ago
      begin
        logic [31:0] newest;
        while ((seq_taken_cycle.size() > 0) && (seq_taken_cycle[0] <= cycle - SEQ_LAG)) begin
          void'(seq_taken_cycle.pop_front());
          seq_settled = seq_taken_value.pop_front();
        end
        newest = (seq_taken_value.size() > 0) ? seq_taken_value[$] : seq_settled;
        if ((out_seq - seq_settled) > (newest - seq_settled)) begin
          fail($sformatf("OUT_SEQ %0d, expected %0d to %0d", out_seq, seq_settled, newest));
        end
      end

      // Collect egress words
      if (tvalid && tready) begin
        words_out++;
        record.push_back(tdata);
        if ((record.size() == 1) && (tdata[31:28] == 4'd2)) begin
          int unsigned first;
          first = next_record_seq;
          for (int unsigned seq = first; seq < first + 32'(tdata[15:0]); seq++) begin
            if ((seq < handed) && (f_hand_cycle[seq] >= cycle)) begin
              fail($sformatf("drop record grew after its first word (frame %0d)", seq));
              break;
            end
          end
        end
        if (tlast) begin
          check_record();
          record.delete();
          seq_taken_cycle.push_back(cycle);
          seq_taken_value.push_back(next_record_seq);
          if (hold_at_record_end) begin
            stall_left = HOLD_CYCLES + 1000;
          end
        end
      end

      // Stub engines finish in any order
      done <= '0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (decode_queue[engine].size() > 0) begin
          if (decode_left[engine] > 0) begin
            decode_left[engine]--;
          end else begin
            finish_decode(engine);
          end
        end
      end

      // Hand over the next frame
      ctx_valid  <= 1'b0;
      drop_valid <= 1'b0;
      if (source_enable && chance(event_percent)) begin
        hand_over();
      end

      // Drive backpressure
      if (stall_left > 0) begin
        stall_left--;
        tready <= 1'b0;
        stall_cycles++;
      end else if (chance(stall_percent)) begin
        stall_left = 32'(rand_range(stall_min, stall_max));
        tready <= 1'b0;
      end else begin
        tready <= chance(ready_percent);
      end

      // The output is idle exactly when nothing is owed
      if ((next_record_seq == handed) && (record.size() == 0) && !ctx_valid && !drop_valid) begin
        if (!out_idle && (cycle > 8) && (out_seq == handed)) begin
          bit settled;
          settled = !tvalid;
          for (int engine = 0; engine < ENGINES; engine++) begin
            settled = settled && !release_pulse[engine];
          end
          if (settled) begin
            fail("output not idle with every record sent");
          end
        end
      end else if (out_idle && (next_record_seq < handed - ((ctx_valid || drop_valid) ? 1 : 0))) begin
        fail($sformatf("output idle with sequence %0d of %0d owed", next_record_seq, handed));
      end
    end
  endtask

  // Default phase settings
  task automatic traffic();
    event_percent = 20;
    drop_percent = 20;
    ready_percent = 100;
    stall_percent = 0;
    stall_min = 10;
    stall_max = 200;
    decode_min = 10;
    decode_max = 2000;
    table_percent = 5;
    source_enable = 1'b1;
    drops_only = 1'b0;
    slot_percent = 50;
  endtask

  // Give both slots one N
  task automatic set_n(input logic [13:0] value);
    slot_n[0] = value;
    slot_n[1] = value;
  endtask

  // Let every record leave
  task automatic drain(input string name);
    longint limit;
    int idle_cycles;
    source_enable = 1'b0;
    stall_percent = 0;
    ready_percent = 100;
    limit = cycle + IDLE_WAIT;
    idle_cycles = 0;
    while ((idle_cycles < 10) && (cycle < limit)) begin
      @(posedge clk);
      idle_cycles = ((next_record_seq == f_drop.size()) && out_idle) ? idle_cycles + 1 : 0;
    end
    if ((next_record_seq != handed) || (handed != f_drop.size()) || !out_idle || (out_seq != handed)) begin
      fail($sformatf(
           "%s: %0d of %0d frames left, idle %0b, OUT_SEQ %0d",
           name,
           next_record_seq,
           handed,
           out_idle,
           out_seq
           ));
    end
    $display(
        "[%0d] %s: %0d frames, %0d frame records, %0d drop records (%0d coalesced), %0d errors",
        cycle, name, handed, frame_records, drop_records, coalesced_records, errors);
  endtask

  // Hold the egress while a record waits and watch OUT_SEQ stay put
  task automatic hold_check(input string name);
    longint limit;
    int unsigned wrong;
    limit = cycle + IDLE_WAIT;
    while (!tvalid && (cycle < limit)) begin
      @(posedge clk);
    end
    if (!tvalid) begin
      fail($sformatf("%s: no record waiting at the egress", name));
    end
    wrong = 0;
    repeat (int'(SEQ_LAG)) @(posedge clk);
    repeat (HOLD_CYCLES) begin
      @(posedge clk);
      if (tready) begin
        fail($sformatf("%s: egress ready while held", name));
        break;
      end
      if (out_seq != next_record_seq) begin
        if (wrong == 0) begin
          fail($sformatf(
               "%s: OUT_SEQ %0d while record %0d waits, expected %0d",
               name,
               out_seq,
               next_record_seq,
               next_record_seq
               ));
        end
        wrong++;
      end
    end
    $display("[%0d] %s: OUT_SEQ %0d held for %0d cycles, %0d cycles wrong", cycle, name, out_seq,
             HOLD_CYCLES, wrong);
  endtask

  // Stop a hung run
  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    errors++;
    $display("FAIL tb_ftd_out: watchdog after %0d cycles", cycle);
    $finish;
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = rng_state ^ {32'h0, seed} ^ ({32'h0, seed} << 40);
    $display("tb_ftd_out: ENGINES %0d, seed %0d", ENGINES, seed);
    set_n(14'd1784);
    traffic();
    source_enable = 1'b0;
    // Start high so the reset below is seen as an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Frames only, random completion order, no backpressure
    $display("[%0d] phase order: frames finish out of order", cycle);
    traffic();
    drop_percent = 0;
    event_percent = 3;
    decode_min = 10;
    decode_max = 40 * ENGINES;
    repeat (30000) @(posedge clk);
    drain("order");
    if ((ENGINES > 1) && (out_of_order_done == 0)) begin
      fail("no frame finished before the frame ahead of it");
    end
    if (overlapped_done == 0) begin
      fail("no frame finished while the other bank of its engine waited for release");
    end

    // Drops between frames with random backpressure
    $display("[%0d] phase drops: drops interleaved, random backpressure", cycle);
    traffic();
    set_n(14'd1000);
    drop_percent  = 30;
    ready_percent = 60;
    stall_percent = 1;
    repeat (40000) @(posedge clk);
    drain("drops");

    // Long stalls let drops gather into runs
    $display("[%0d] phase stalls: long egress stalls", cycle);
    traffic();
    set_n(14'd257);
    event_percent = 10;
    drop_percent = 10;
    stall_percent = 2;
    stall_min = 500;
    stall_max = 3000;
    ready_percent = 80;
    table_percent = 20;
    repeat (60000) @(posedge clk);
    drain("stalls");
    if (coalesced_records == 0) begin
      fail("no drop record covered more than one frame");
    end

    // Two slots of different N, mixed at random and in runs of one slot
    $display("[%0d] phase slots: frames of two slots with their own N", cycle);
    for (int round = 0; round < 3; round++) begin
      traffic();
      slot_n[0] = (round == 0) ? 14'd8920 : 14'(rand_range(256, 8920));
      slot_n[1] = (round == 0) ? 14'd257 : 14'(rand_range(256, 8920));
      slot_percent = (round == 2) ? 90 : 50;
      event_percent = 3;
      drop_percent = 15;
      ready_percent = 80;
      stall_percent = 1;
      repeat (30000) @(posedge clk);
      drain($sformatf("slots %0d, N %0d and %0d", round, slot_n[0], slot_n[1]));
    end
    if ((slot_records[0] == 0) || (slot_records[1] == 0)) begin
      fail($sformatf(
           "frame records of slot 0: %0d, of slot 1: %0d", slot_records[0], slot_records[1]));
    end

    // Largest N, frames back to back
    $display("[%0d] phase long: N of 8920", cycle);
    traffic();
    set_n(14'd8920);
    event_percent = 2;
    drop_percent  = 10;
    ready_percent = 90;
    repeat (40000) @(posedge clk);
    drain("long");

    // A run longer than the run queue holds in full records
    $display("[%0d] phase saturate: %0d drops while the egress is held", cycle, LONG_RUN);
    traffic();
    set_n(14'd256);
    drops_only = 1'b1;
    event_percent = 100;
    stall_left = 32'(LONG_RUN + 10000);
    repeat (LONG_RUN) @(posedge clk);
    drops_only = 1'b0;
    event_percent = 20;
    $display("[%0d] phase saturate: %0d frames handed over, releasing the egress", cycle, handed);
    repeat (12000) @(posedge clk);
    drain("saturate");
    if (saturated_records <= RUN_QUEUE) begin
      fail($sformatf(
           "%0d drop records at the count limit, expected more than %0d",
           saturated_records,
           RUN_QUEUE
           ));
    end
    if (split_records == 0) begin
      fail("no run was split into several drop records");
    end

    // Hold the egress before a frame record and again before a drop record
    $display("[%0d] phase hold: OUT_SEQ while records wait at a held egress", cycle);
    traffic();
    set_n(14'd1784);
    source_enable = 1'b0;
    drop_percent = 0;
    decode_min = 50;
    decode_max = 50;
    stall_left = 32'(4 * HOLD_CYCLES);
    @(negedge clk);
    hand_over();
    drops_only = 1'b1;
    repeat (HOLD_DROPS) begin
      @(negedge clk);
      hand_over();
    end
    drops_only = 1'b0;
    hold_check("hold frame");
    begin
      int unsigned seq_mark;
      seq_mark = next_record_seq;
      hold_at_record_end = 1'b1;
      stall_left = 0;
      while (next_record_seq == seq_mark) begin
        @(posedge clk);
      end
      hold_at_record_end = 1'b0;
      hold_check("hold drop");
      seq_mark = next_record_seq;
      stall_left = 0;
      while (next_record_seq == seq_mark) begin
        @(posedge clk);
      end
      if (next_record_seq - seq_mark != HOLD_DROPS) begin
        fail($sformatf("hold drop: drop record covered %0d frames, expected %0d", next_record_seq - seq_mark,
                       HOLD_DROPS));
      end
    end
    drain("hold");

    // Reset in mid-traffic, then a frame in the first cycle after it
    $display("[%0d] phase reset: reset under traffic", cycle);
    traffic();
    ready_percent = 50;
    repeat (5000) @(posedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    hand_over();
    traffic();
    repeat (10000) @(posedge clk);
    drain("reset");

    $display("tb_ftd_out: %0d words, %0d frame records (%0d table, %0d CRC fail), %0d drop records",
             words_out, frame_records, table_records, crc_fail_records, drop_records);
    $display("tb_ftd_out: %0d frame records of slot 0, %0d of slot 1", slot_records[0],
             slot_records[1]);
    $display(
        "tb_ftd_out: %0d coalesced, %0d at the count limit, %0d split, largest count %0d, %0d stalled cycles",
        coalesced_records, saturated_records, split_records, max_count, stall_cycles);
    if (errors == 0) begin
      $display("PASS tb_ftd_out");
    end else begin
      $display("FAIL tb_ftd_out: %0d errors", errors);
    end
    $finish;
  end

  final begin
    if (errors != 0) begin
      $fatal(1, "tb_ftd_out failed");
    end
  end

endmodule
