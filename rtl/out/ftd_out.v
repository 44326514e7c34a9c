// In-order release and egress

module ftd_out #(
    parameter ENGINES = 4,
    parameter RUN_W = 48,
    parameter RECORD_MAX = 65535
) (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_ctl_ctx_valid,
    ftd_ctl_ctx_engine,
    ftd_ctl_ctx_bank,
    ftd_ctl_ctx_time,
    ftd_ctl_ctx_snr,
    ftd_ctl_ctx_slip,
    ftd_ctl_ctx_flags,
    ftd_ring_drop_valid,
    ftd_ring_drop_time,
    ftd_eng_done,
    ftd_eng_done_bank,
    ftd_eng_done_iter,
    ftd_eng_done_bound,
    ftd_eng_done_reason,
    ftd_eng_done_crc,
    ftd_eng_done_errors,
    ftd_eng_done_slot,
    ftd_out_dec_addr,
    ftd_out_dec_bank,
    ftd_eng_dec_data,
    ftd_out_release,
    ftd_out_release_bank,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    ftd_out_seq,
    ftd_out_frame_left,
    ftd_out_frame_iter,
    ftd_out_frame_slot,
    ftd_out_crc_fail,
    ftd_out_drop_left,
    ftd_out_drop_count,
    ftd_out_idle
);

  `include "ftd_defs.vh"
  `include "ftd_plumb_defs.vh"

  localparam integer SLOTS = 2 * ENGINES;
  localparam integer CODE_SLOTS = 2;
  localparam integer ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam integer SLOT_W = ENGINE_W + 1;
  localparam integer TOKEN_W = SLOT_W + 1;
  localparam integer TOKEN_DEPTH = 4 * ENGINES + 3;
  localparam integer TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam integer CTX_W = FTD_TIME_W + FTD_SNR_W + FTD_DESC_SLIP_W + FTD_DESC_FLAGS_W;
  localparam integer SUMMARY_W = 3 + FTD_ITER_W + FTD_DROP_COUNT_W;
  localparam integer EGRESS_W = FTD_OUT_W + 1;
  localparam integer HDR_LAST_INT = FTD_HDR_WORDS - 1;
  localparam [FTD_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [FTD_HDR_INDEX_W-1:0] HDR_LAST = HDR_LAST_INT[FTD_HDR_INDEX_W-1:0];
  localparam [FTD_EGRESS_COUNT_W:0] EGRESS_DEPTH = FTD_EGRESS_DEPTH[FTD_EGRESS_COUNT_W:0];
  localparam [FTD_SUMMARY_COUNT_W-1:0] SUMMARY_DEPTH = FTD_SUMMARY_DEPTH[FTD_SUMMARY_COUNT_W-1:0];
  localparam [FTD_DEC_ADDR_W-1:0] DEC_ADDR_IDLE = {FTD_DEC_ADDR_W{1'b1}};
  localparam [3:0] REC_FRAME = FTD_REC_FRAME[3:0];
  localparam [3:0] REC_DROP = FTD_REC_DROP[3:0];
  localparam [FTD_REASON_W-1:0] REASON_TABLE = FTD_REASON_TABLE[FTD_REASON_W-1:0];
  localparam [FTD_REASON_W-1:0] REASON_DROPPED = FTD_REASON_DROPPED[FTD_REASON_W-1:0];
  localparam [FTD_CRCRES_W-1:0] CRC_FAIL = FTD_CRCRES_FAIL[FTD_CRCRES_W-1:0];
  localparam integer DEC_OFFSET_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [CODE_SLOTS*FTD_N_W-1:0] ftd_csr_n;
  input wire ftd_ctl_ctx_valid;
  input wire [ENGINES-1:0] ftd_ctl_ctx_engine;
  input wire ftd_ctl_ctx_bank;
  input wire [FTD_TIME_W-1:0] ftd_ctl_ctx_time;
  input wire [FTD_SNR_W-1:0] ftd_ctl_ctx_snr;
  input wire [FTD_SLIP_W-1:0] ftd_ctl_ctx_slip;
  input wire [FTD_FLAGS_W-1:0] ftd_ctl_ctx_flags;
  input wire ftd_ring_drop_valid;
  input wire [FTD_TIME_W-1:0] ftd_ring_drop_time;
  input wire [ENGINES-1:0] ftd_eng_done;
  input wire [ENGINES-1:0] ftd_eng_done_bank;
  input wire [ENGINES*FTD_ITER_W-1:0] ftd_eng_done_iter;
  input wire [ENGINES*FTD_ITER_W-1:0] ftd_eng_done_bound;
  input wire [ENGINES*FTD_REASON_W-1:0] ftd_eng_done_reason;
  input wire [ENGINES*FTD_CRCRES_W-1:0] ftd_eng_done_crc;
  input wire [ENGINES*FTD_ERRORS_W-1:0] ftd_eng_done_errors;
  input wire [ENGINES-1:0] ftd_eng_done_slot;
  output wire [ENGINES*FTD_DEC_ADDR_W-1:0] ftd_out_dec_addr;
  output wire [ENGINES-1:0] ftd_out_dec_bank;
  input wire [ENGINES*FTD_DEC_WORD_W-1:0] ftd_eng_dec_data;
  output reg [ENGINES-1:0] ftd_out_release;
  output reg [ENGINES-1:0] ftd_out_release_bank;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [FTD_OUT_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  output reg [FTD_SEQ_W-1:0] ftd_out_seq;
  output reg ftd_out_frame_left;
  output reg [FTD_ITER_W-1:0] ftd_out_frame_iter;
  output reg ftd_out_frame_slot;
  output reg ftd_out_crc_fail;
  output reg ftd_out_drop_left;
  output reg [FTD_DROP_COUNT_W-1:0] ftd_out_drop_count;
  output wire ftd_out_idle;

  // Context and results per decision bank
  wire [SLOTS-1:0] slot_ctx_valid;
  wire [SLOTS-1:0] slot_done;
  wire [SLOTS*CTX_W-1:0] slot_ctx;
  wire [SLOTS*FTD_RESULT_W-1:0] slot_result;
  wire [SLOTS-1:0] held_code_slot;
  reg [ENGINE_W-1:0] ctx_engine;
  wire [SLOT_W-1:0] ctx_slot;

  // Release order
  wire token_push;
  wire [TOKEN_W-1:0] token_in;
  wire token_valid;
  wire [TOKEN_W-1:0] token_head;
  wire token_load;
  reg next_valid;
  reg next_is_drop;
  reg [SLOT_W-1:0] next_slot;

  // Drop runs
  wire new_run;
  wire open_valid;
  wire drop_waiting;
  wire drop_start;
  wire run_valid;
  wire run_last;
  wire [FTD_TIME_W-1:0] run_time;
  wire [FTD_DROP_COUNT_W-1:0] piece_frames;

  // Record sequencer
  reg [FTD_OUT_STATE_W-1:0] state;
  reg [FTD_HDR_INDEX_W-1:0] hdr_index;
  reg [FTD_PAYLOAD_W-1:0] pay_index;
  reg [FTD_PAYLOAD_W-1:0] pay_words;
  reg rec_frame;
  reg [SLOT_W-1:0] rec_slot;
  reg [FTD_OUT_W-1:0] hdr_word0;
  reg [FTD_SEQ_W-1:0] hdr_seq;
  reg [FTD_TIME_W-1:0] hdr_time;
  reg [FTD_OUT_W-1:0] hdr_word4;
  reg [FTD_OUT_W-1:0] hdr_word5;
  reg [FTD_OUT_W-1:0] hdr_word;
  wire start_ready;
  wire start;
  wire start_final;
  reg [FTD_SEQ_W-1:0] start_seq;
  wire [FTD_SEQ_W-1:0] start_span;
  wire can_issue;
  wire issue_header;
  wire issue_payload;
  reg start_done;
  reg [CTX_W-1:0] start_ctx;
  reg [FTD_RESULT_W-1:0] start_result;
  reg start_code_slot;
  wire [FTD_N_W-1:0] start_n;
  reg [DEC_OFFSET_W-1:0] rec_tail_bits;
  wire [FTD_TIME_W-1:0] start_ctx_time;
  wire [FTD_SNR_W-1:0] start_ctx_snr;
  wire [FTD_DESC_SLIP_W-1:0] start_ctx_slip;
  wire [FTD_DESC_FLAGS_W-1:0] start_ctx_flags;
  wire [FTD_ITER_W-1:0] start_iter;
  wire [FTD_ITER_W-1:0] start_bound;
  wire [FTD_REASON_W-1:0] start_reason;
  wire [FTD_CRCRES_W-1:0] start_crc;
  wire [FTD_ERRORS_W-1:0] start_errors;
  wire [FTD_PAYLOAD_W-1:0] n_words;
  wire [FTD_PAYLOAD_W-1:0] frame_words;

  // Word stage
  reg word_valid_s1;
  reg word_payload_s1;
  reg word_last_s1;
  reg word_tail_s1;
  reg word_release_s1;
  reg [SLOT_W-1:0] word_slot_s1;
  reg [FTD_OUT_W-1:0] word_header_s1;
  wire [ENGINE_W-1:0] word_engine_s1;
  reg [FTD_DEC_WORD_W-1:0] dec_word_s1;
  reg [FTD_DEC_WORD_W-1:0] tail_mask;
  wire [FTD_OUT_W-1:0] word_data_s1;

  // Egress and record events
  wire [EGRESS_W-1:0] egress_head;
  wire [FTD_EGRESS_COUNT_W-1:0] egress_count;
  wire record_end;
  wire summary_valid;
  wire [SUMMARY_W-1:0] summary_in;
  wire [SUMMARY_W-1:0] summary_head;
  wire [FTD_SUMMARY_COUNT_W-1:0] summary_count;
  wire unused_summary_ready;
  wire [FTD_SLIP_W-FTD_DESC_SLIP_W+FTD_FLAGS_W-FTD_DESC_FLAGS_W-1:0] unused_ctx_bits;

  // Queue state read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire token_ready;
  wire [TOKEN_COUNT_W-1:0] token_count;
  wire egress_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  integer bit_index;
  integer engine;
  integer index;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam integer SLOT_ENGINE = slot / 2;
      localparam integer SLOT_BANK_INT = slot % 2;
      localparam [0:0] SLOT_BANK = SLOT_BANK_INT[0:0];
      localparam [SLOT_W-1:0] SLOT_ID = slot;

      reg ctx_valid;
      reg done;
      reg [CTX_W-1:0] ctx;
      reg [FTD_RESULT_W-1:0] result;
      reg code_slot;
      wire ctx_write;
      wire done_write;
      wire clear;

      assign ctx_write = ftd_ctl_ctx_valid && ftd_ctl_ctx_engine[SLOT_ENGINE] && (ftd_ctl_ctx_bank == SLOT_BANK);
      assign done_write = ftd_eng_done[SLOT_ENGINE] && (ftd_eng_done_bank[SLOT_ENGINE] == SLOT_BANK);
      assign clear = start && !next_is_drop && (next_slot == SLOT_ID);

      // Track the frame held in this bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_valid <= 1'b0;
          done <= 1'b0;
        end else begin
          if (ctx_write) begin
            ctx_valid <= 1'b1;
          end else if (clear) begin
            ctx_valid <= 1'b0;
          end
          if (done_write) begin
            done <= 1'b1;
          end else if (clear) begin
            done <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (ctx_write) begin
          ctx <= {
            ftd_ctl_ctx_time,
            ftd_ctl_ctx_snr,
            ftd_ctl_ctx_slip[FTD_DESC_SLIP_W-1:0],
            ftd_ctl_ctx_flags[FTD_DESC_FLAGS_W-1:0]
          };
        end
        if (done_write) begin
          result <= {
            ftd_eng_done_iter[SLOT_ENGINE*FTD_ITER_W+:FTD_ITER_W],
            ftd_eng_done_bound[SLOT_ENGINE*FTD_ITER_W+:FTD_ITER_W],
            ftd_eng_done_reason[SLOT_ENGINE*FTD_REASON_W+:FTD_REASON_W],
            ftd_eng_done_crc[SLOT_ENGINE*FTD_CRCRES_W+:FTD_CRCRES_W],
            ftd_eng_done_errors[SLOT_ENGINE*FTD_ERRORS_W+:FTD_ERRORS_W]
          };
          code_slot <= ftd_eng_done_slot[SLOT_ENGINE];
        end
      end

      assign slot_ctx_valid[slot] = ctx_valid;
      assign slot_done[slot] = done;
      assign slot_ctx[slot*CTX_W+:CTX_W] = ctx;
      assign slot_result[slot*FTD_RESULT_W+:FTD_RESULT_W] = result;
      assign held_code_slot[slot] = code_slot;
    end
  endgenerate

  // Keep only the defined flags and the slip range
  assign unused_ctx_bits = {
    ftd_ctl_ctx_slip[FTD_SLIP_W-1:FTD_DESC_SLIP_W],
    ftd_ctl_ctx_flags[FTD_FLAGS_W-1:FTD_DESC_FLAGS_W]
  };

  // Number the bank a new context goes to
  always @(*) begin
    ctx_engine = {ENGINE_W{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (ftd_ctl_ctx_engine[engine]) begin
        ctx_engine = engine[ENGINE_W-1:0];
      end
    end
  end

  assign ctx_slot   = {ctx_engine, ftd_ctl_ctx_bank};

  // Queue one token per frame and per drop run
  assign token_push = ftd_ctl_ctx_valid || new_run;
  assign token_in   = ftd_ctl_ctx_valid ? {1'b0, ctx_slot} : {1'b1, {SLOT_W{1'b0}}};

  ftd_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH),
      .COUNT_WIDTH(TOKEN_COUNT_W)
  ) u_tokens (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(token_push),
      .in_ready(token_ready),
      .in_data(token_in),
      .out_valid(token_valid),
      .out_ready(token_load),
      .out_data(token_head),
      .count(token_count)
  );

  // Hold the next token in a register
  // A drop token stays until the last record of its run has started.
  assign token_load = token_valid && (!next_valid || start_final);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (token_load) begin
      next_valid <= 1'b1;
    end else if (start_final) begin
      next_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (token_load) begin
      next_is_drop <= token_head[SLOT_W];
      next_slot <= token_head[SLOT_W-1:0];
    end
  end

  // Queue drops as runs and split them into records
  assign drop_waiting = (state == FTD_OUT_IDLE) && next_valid && next_is_drop;
  assign drop_start   = start && next_is_drop;

  ftd_out_drops #(
      .ENGINES(ENGINES),
      .RUN_W(RUN_W),
      .RECORD_MAX(RECORD_MAX)
  ) u_drops (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_ring_drop_valid(ftd_ring_drop_valid),
      .ftd_ring_drop_time(ftd_ring_drop_time),
      .ftd_ctl_ctx_valid(ftd_ctl_ctx_valid),
      .drop_waiting(drop_waiting),
      .drop_start(drop_start),
      .new_run(new_run),
      .open_valid(open_valid),
      .run_valid(run_valid),
      .run_last(run_last),
      .run_time(run_time),
      .piece_frames(piece_frames)
  );

  // Start the record whose turn it is
  always @(*) begin
    start_done = 1'b0;
    start_ctx = {CTX_W{1'b0}};
    start_result = {FTD_RESULT_W{1'b0}};
    start_code_slot = 1'b0;
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (next_slot == index[SLOT_W-1:0]) begin
        start_done = slot_done[index];
        start_ctx = slot_ctx[index*CTX_W+:CTX_W];
        start_result = slot_result[index*FTD_RESULT_W+:FTD_RESULT_W];
        start_code_slot = held_code_slot[index];
      end
    end
  end

  assign start_ready = next_valid && (next_is_drop ? run_valid : start_done);
  assign start = (state == FTD_OUT_IDLE) && start_ready && (summary_count < SUMMARY_DEPTH);
  assign start_final = start && (!next_is_drop || run_last);

  assign {start_ctx_time, start_ctx_snr, start_ctx_slip, start_ctx_flags} = start_ctx;
  assign {start_iter, start_bound, start_reason, start_crc, start_errors} = start_result;
  assign start_n = ftd_csr_n[start_code_slot*FTD_N_W+:FTD_N_W];
  assign n_words = start_n[FTD_N_W-1:DEC_OFFSET_W] +
      {{(FTD_PAYLOAD_W - 1) {1'b0}}, (start_n[DEC_OFFSET_W-1:0] != {DEC_OFFSET_W{1'b0}})};
  assign frame_words = (start_reason == REASON_TABLE) ? {FTD_PAYLOAD_W{1'b0}} : n_words;

  // Number the records as they start
  assign start_span = next_is_drop ? {{(FTD_SEQ_W - FTD_DROP_COUNT_W) {1'b0}}, piece_frames} : SEQ_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seq <= {FTD_SEQ_W{1'b0}};
    end else if (start) begin
      start_seq <= start_seq + start_span;
    end
  end

  // Format the header at the start
  always @(posedge clk) begin
    if (start) begin
      hdr_seq  <= start_seq;
      rec_slot <= next_slot;
      if (next_is_drop) begin
        hdr_word0 <= {REC_DROP, REASON_DROPPED, {FTD_FLAGS_W{1'b0}}, piece_frames};
        hdr_time  <= run_time;
        hdr_word4 <= {FTD_OUT_W{1'b0}};
        hdr_word5 <= {FTD_OUT_W{1'b0}};
        pay_words <= {FTD_PAYLOAD_W{1'b0}};
      end else begin
        hdr_word0 <= {
          REC_FRAME,
          start_reason,
          {(FTD_FLAGS_W - FTD_DESC_FLAGS_W) {1'b0}},
          start_ctx_flags,
          {(16 - FTD_N_W) {1'b0}},
          start_n
        };
        hdr_time <= start_ctx_time;
        hdr_word4 <= {
          {(FTD_HDR_ITER_W - FTD_ITER_W) {1'b0}},
          start_iter,
          {(FTD_HDR_ITER_W - FTD_ITER_W) {1'b0}},
          start_bound,
          start_errors
        };
        hdr_word5 <= {
          start_ctx_snr,
          {(FTD_SLIP_W - FTD_DESC_SLIP_W) {start_ctx_slip[FTD_DESC_SLIP_W-1]}},
          start_ctx_slip,
          {(FTD_OUT_W - FTD_SNR_W - FTD_SLIP_W - FTD_CRCRES_W - 1) {1'b0}},
          start_code_slot,
          start_crc
        };
        pay_words <= frame_words;
        rec_tail_bits <= start_n[DEC_OFFSET_W-1:0];
      end
    end
  end

  // Step through header and payload words
  assign can_issue = ({1'b0, egress_count} + {{FTD_EGRESS_COUNT_W{1'b0}}, word_valid_s1}) < EGRESS_DEPTH;
  assign issue_header = (state == FTD_OUT_HEADER) && can_issue;
  assign issue_payload = (state == FTD_OUT_PAYLOAD) && can_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FTD_OUT_IDLE;
      rec_frame <= 1'b0;
      hdr_index <= {FTD_HDR_INDEX_W{1'b0}};
      pay_index <= {FTD_PAYLOAD_W{1'b0}};
    end else begin
      case (state)
        FTD_OUT_IDLE: begin
          if (start) begin
            state <= FTD_OUT_HEADER;
            rec_frame <= !next_is_drop;
            hdr_index <= {FTD_HDR_INDEX_W{1'b0}};
          end
        end
        FTD_OUT_HEADER: begin
          if (issue_header) begin
            hdr_index <= hdr_index + 1'b1;
            if (hdr_index == HDR_LAST) begin
              state <= (pay_words == {FTD_PAYLOAD_W{1'b0}}) ? FTD_OUT_IDLE : FTD_OUT_PAYLOAD;
              pay_index <= {FTD_PAYLOAD_W{1'b0}};
            end
          end
        end
        FTD_OUT_PAYLOAD: begin
          if (issue_payload) begin
            pay_index <= pay_index + 1'b1;
            if (pay_index == pay_words - 1'b1) begin
              state <= FTD_OUT_IDLE;
            end
          end
        end
        default: begin
          state <= FTD_OUT_IDLE;
        end
      endcase
    end
  end

  always @(*) begin
    case (hdr_index)
      3'd0: hdr_word = hdr_word0;
      3'd1: hdr_word = hdr_seq;
      3'd2: hdr_word = hdr_time[FTD_OUT_W-1:0];
      3'd3: hdr_word = hdr_time[FTD_TIME_W-1:FTD_OUT_W];
      3'd4: hdr_word = hdr_word4;
      default: hdr_word = hdr_word5;
    endcase
  end

  // Address the decision bank being read
  genvar read_engine;
  generate
    for (read_engine = 0; read_engine < ENGINES; read_engine = read_engine + 1) begin : g_read
      localparam [ENGINE_W-1:0] ENGINE_ID = read_engine;
      wire reading;

      assign reading = (state == FTD_OUT_PAYLOAD) && (rec_slot[SLOT_W-1:1] == ENGINE_ID);
      assign ftd_out_dec_addr[read_engine*FTD_DEC_ADDR_W+:FTD_DEC_ADDR_W] = reading ?
          {{(FTD_DEC_ADDR_W - FTD_PAYLOAD_W) {1'b0}}, pay_index} : DEC_ADDR_IDLE;
      assign ftd_out_dec_bank[read_engine] = rec_slot[0];
    end
  endgenerate

  // Carry each word one cycle, the read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1 <= 1'b0;
      word_payload_s1 <= 1'b0;
      word_last_s1 <= 1'b0;
      word_tail_s1 <= 1'b0;
      word_release_s1 <= 1'b0;
    end else begin
      word_valid_s1 <= issue_header || issue_payload;
      word_payload_s1 <= issue_payload;
      word_last_s1 <= (issue_header && (hdr_index == HDR_LAST) && (pay_words == {FTD_PAYLOAD_W{1'b0}})) ||
          (issue_payload && (pay_index == pay_words - 1'b1));
      word_tail_s1 <= issue_payload && (pay_index == pay_words - 1'b1);
      word_release_s1 <= rec_frame && ((issue_header && (hdr_index == HDR_LAST) && (pay_words == {FTD_PAYLOAD_W{1'b0}})) ||
          (issue_payload && (pay_index == pay_words - 1'b1)));
    end
  end

  always @(posedge clk) begin
    if (issue_header || issue_payload) begin
      word_slot_s1   <= rec_slot;
      word_header_s1 <= hdr_word;
    end
  end

  // Clear decisions past N in the last word
  always @(*) begin
    for (bit_index = 0; bit_index < FTD_DEC_WORD_W; bit_index = bit_index + 1) begin
      tail_mask[FTD_DEC_WORD_W-1-bit_index] = (rec_tail_bits == {DEC_OFFSET_W{1'b0}}) ||
          (bit_index[DEC_OFFSET_W-1:0] < rec_tail_bits);
    end
  end

  assign word_engine_s1 = word_slot_s1[SLOT_W-1:1];

  always @(*) begin
    dec_word_s1 = {FTD_DEC_WORD_W{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (word_engine_s1 == engine[ENGINE_W-1:0]) begin
        dec_word_s1 = ftd_eng_dec_data[engine*FTD_DEC_WORD_W+:FTD_DEC_WORD_W];
      end
    end
  end

  assign word_data_s1 = !word_payload_s1 ? word_header_s1 : word_tail_s1 ? (dec_word_s1 & tail_mask) : dec_word_s1;

  // Free the bank once its last word is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_out_release <= {ENGINES{1'b0}};
      ftd_out_release_bank <= {ENGINES{1'b0}};
    end else begin
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        ftd_out_release[engine] <= word_valid_s1 && word_release_s1 && (word_engine_s1 == engine[ENGINE_W-1:0]);
        ftd_out_release_bank[engine] <= word_slot_s1[0];
      end
    end
  end

  // Egress words
  ftd_fifo #(
      .WIDTH(EGRESS_W),
      .DEPTH(FTD_EGRESS_DEPTH),
      .COUNT_WIDTH(FTD_EGRESS_COUNT_W)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(word_valid_s1),
      .in_ready(egress_ready),
      .in_data({word_last_s1, word_data_s1}),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data(egress_head),
      .count(egress_count)
  );

  assign m_axis_tlast = egress_head[FTD_OUT_W];
  assign m_axis_tdata = egress_head[FTD_OUT_W-1:0];

  // Report each record as its last word leaves
  assign record_end = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign summary_in = next_is_drop ? {3'b000, {FTD_ITER_W{1'b0}}, piece_frames} : {
    1'b1, (start_crc == CRC_FAIL), start_code_slot, start_iter, {FTD_DROP_COUNT_W{1'b0}}
  };

  ftd_fifo #(
      .WIDTH(SUMMARY_W),
      .DEPTH(FTD_SUMMARY_DEPTH),
      .COUNT_WIDTH(FTD_SUMMARY_COUNT_W)
  ) u_summary (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start),
      .in_ready(unused_summary_ready),
      .in_data(summary_in),
      .out_valid(summary_valid),
      .out_ready(record_end),
      .out_data(summary_head),
      .count(summary_count)
  );

  // Advance OUT_SEQ only once the whole record has been taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_out_seq <= {FTD_SEQ_W{1'b0}};
    end else if (record_end) begin
      ftd_out_seq <= ftd_out_seq + (summary_head[SUMMARY_W-1] ? SEQ_ONE :
          {{(FTD_SEQ_W - FTD_DROP_COUNT_W) {1'b0}}, summary_head[FTD_DROP_COUNT_W-1:0]});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_out_frame_left <= 1'b0;
      ftd_out_crc_fail   <= 1'b0;
      ftd_out_drop_left  <= 1'b0;
      ftd_out_frame_iter <= {FTD_ITER_W{1'b0}};
      ftd_out_frame_slot <= 1'b0;
      ftd_out_drop_count <= {FTD_DROP_COUNT_W{1'b0}};
    end else begin
      ftd_out_frame_left <= record_end && summary_head[SUMMARY_W-1];
      ftd_out_crc_fail   <= record_end && summary_head[SUMMARY_W-1] && summary_head[SUMMARY_W-2];
      ftd_out_drop_left  <= record_end && !summary_head[SUMMARY_W-1];
      if (record_end) begin
        ftd_out_frame_iter <= summary_head[FTD_DROP_COUNT_W+:FTD_ITER_W];
        ftd_out_frame_slot <= summary_head[SUMMARY_W-3];
        ftd_out_drop_count <= summary_head[FTD_DROP_COUNT_W-1:0];
      end
    end
  end

  assign ftd_out_idle = !token_valid && !next_valid && !open_valid && !run_valid && (state == FTD_OUT_IDLE) &&
      !word_valid_s1 &&
      !m_axis_tvalid && !summary_valid && (slot_ctx_valid == {SLOTS{1'b0}});

endmodule
