// Depunctured pair stream

module ftd_bm_read_radix4 (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    reg_words,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    even_read,
    even_addr,
    even_data,
    odd_read,
    odd_addr,
    odd_data,
    ftd_bm_pair_valid,
    ftd_bm_pair_ready,
    ftd_bm_pair_rs,
    ftd_bm_pair_r1,
    ftd_bm_pair_r2,
    ftd_bm_pair_r3,
    ftd_bm_pair_tx,
    ftd_bm_pair_k,
    ftd_bm_pair_single,
    ftd_bm_pair_last,
    ftd_bm_read_done,
    ftd_bm_read_busy
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  // Buffer geometry
  localparam integer BUF_WORDS = FTD_R4_CH_BUF_WORDS;
  localparam integer PTR_W = 3;
  localparam integer COUNT_W = 3;
  localparam integer FETCH_W = 2;
  localparam integer WINDOW_WORDS = 3;
  localparam integer WINDOW_SYMS = WINDOW_WORDS * FTD_RING_LANES;
  localparam integer BANK_ADDR_W = FTD_R4_CH_BANK_ADDR_W;

  // Pair layout, outputs rs, r1, r2, r3 of the low step then the high step
  localparam integer OUTPUTS = 2 * FTD_R4_STEPS;
  localparam integer PAIR_OUTPUTS = FTD_R4_STEPS * OUTPUTS;
  localparam integer OFFSET_W = 4;
  localparam integer USED_W = 4;
  localparam integer INDEX_W = 5;
  localparam integer END_W = 5;
  localparam integer PAIR_INDEX_W = FTD_N_W - 1;

  localparam integer PTR_LAST_VALUE = BUF_WORDS - 1;
  localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_VALUE[PTR_W-1:0];
  localparam [COUNT_W-1:0] BUF_FULL = BUF_WORDS[COUNT_W-1:0];
  localparam [FETCH_W-1:0] FETCH_NONE = 2'd0;
  localparam [FETCH_W-1:0] FETCH_ONE = 2'd1;
  localparam [FETCH_W-1:0] FETCH_TWO = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [FTD_CH_ADDR_W-1:0] reg_words;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  output wire even_read;
  output wire [BANK_ADDR_W-1:0] even_addr;
  input wire [FTD_RING_WORD_W-1:0] even_data;
  output wire odd_read;
  output wire [BANK_ADDR_W-1:0] odd_addr;
  input wire [FTD_RING_WORD_W-1:0] odd_data;
  output reg ftd_bm_pair_valid;
  input wire ftd_bm_pair_ready;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_rs;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r1;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r2;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r3;
  output reg [FTD_R4_PAIR_TX_W-1:0] ftd_bm_pair_tx;
  output wire [FTD_N_W-1:0] ftd_bm_pair_k;
  output reg ftd_bm_pair_single;
  output reg ftd_bm_pair_last;
  output reg ftd_bm_read_done;
  output wire ftd_bm_read_busy;

  // Word fetch
  reg fetch_active;
  reg [FTD_CH_ADDR_W-1:0] fetch_word;
  reg [FETCH_W-1:0] inflight;
  reg inflight_odd_first;
  wire [FTD_CH_ADDR_W-1:0] words_left;
  wire [COUNT_W:0] committed;
  wire room_two;
  wire room_one;
  wire [FETCH_W-1:0] fetch_count;
  wire [FTD_CH_ADDR_W-1:0] fetch_end;
  wire fetch_odd;

  // Word buffer
  reg [FTD_RING_WORD_W-1:0] buffer[0:BUF_WORDS-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [COUNT_W-1:0] count;
  wire [PTR_W-1:0] write_next;
  wire [FTD_RING_WORD_W-1:0] push_first;
  wire [FTD_RING_WORD_W-1:0] push_second;
  wire [FETCH_W-1:0] pop_count;
  wire [PTR_W-1:0] read_plus_one;
  wire [PTR_W-1:0] read_plus_two;
  wire [PTR_W-1:0] read_advanced;
  wire [WINDOW_SYMS*FTD_LLR_W-1:0] window;

  // Pair walk
  reg step_active;
  reg c2;
  reg [PAIR_INDEX_W-1:0] pair_index;
  reg [PAIR_INDEX_W-1:0] last_pair;
  reg odd_n;
  reg [FTD_BM_PHASE_W-1:0] phase;
  reg [FTD_BM_LANE_W-1:0] lane;
  reg [USED_W-1:0] used;
  reg single;
  reg [PAIR_OUTPUTS*OFFSET_W-1:0] offsets;
  reg [PAIR_OUTPUTS-1:0] sent;
  reg [FTD_R4_PAIR_TX_W-1:0] tx;
  reg [PAIR_INDEX_W-1:0] out_index;
  wire [FTD_BM_PHASE_W-1:0] phase_high;
  wire [FTD_BM_PHASE_W-1:0] next_phase;
  wire [FTD_BM_PHASE_W-1:0] next_phase_high;
  wire [END_W-1:0] end_lane;
  wire [FETCH_W-1:0] words_needed;
  wire have_words;
  wire advance;
  wire is_last;
  wire [PAIR_OUTPUTS*FTD_LLR_W-1:0] values;

  // Layout of the next pair
  wire [FTD_BM_PHASE_W-1:0] layout_phase;
  wire [FTD_BM_PHASE_W-1:0] layout_phase_high;
  wire layout_c2;
  wire layout_single;
  wire [FTD_OUTS_REG-1:0] layout_mask[0:FTD_R4_STEPS-1];
  wire [USED_W-1:0] layout_used[0:FTD_R4_STEPS-1];
  wire [PAIR_OUTPUTS*OFFSET_W-1:0] layout_offsets;
  wire [PAIR_OUTPUTS-1:0] layout_sent;
  wire [FTD_R4_PAIR_TX_W-1:0] layout_tx;
  wire [USED_W-1:0] layout_pair_used;

  // Limit the fetch to the words left and the room in the buffer
  assign words_left = reg_words - fetch_word;
  assign committed = {1'b0, count} + {{(COUNT_W - 1) {1'b0}}, inflight};
  assign room_two = committed <= {1'b0, BUF_FULL - 3'd2};
  assign room_one = committed < {1'b0, BUF_FULL};
  assign fetch_count = !fetch_active ? FETCH_NONE :
      (room_two && (words_left != {{(FTD_CH_ADDR_W - 1) {1'b0}}, 1'b1})) ? FETCH_TWO :
      room_one ? FETCH_ONE : FETCH_NONE;
  assign fetch_end = fetch_word + {{(FTD_CH_ADDR_W - FETCH_W) {1'b0}}, fetch_count};

  // Read even words from bank 0 and odd words from bank 1, each at word / 2
  assign fetch_odd = fetch_word[0];
  assign even_read = (fetch_count == FETCH_TWO) || ((fetch_count == FETCH_ONE) && !fetch_odd);
  assign odd_read = (fetch_count == FETCH_TWO) || ((fetch_count == FETCH_ONE) && fetch_odd);
  assign even_addr = fetch_word[FTD_CH_ADDR_W-1:1] + {{(BANK_ADDR_W - 1) {1'b0}}, fetch_odd};
  assign odd_addr = fetch_word[FTD_CH_ADDR_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_word <= {FTD_CH_ADDR_W{1'b0}};
      inflight <= FETCH_NONE;
      inflight_odd_first <= 1'b0;
      ftd_bm_read_done <= 1'b0;
    end else if (ftd_seq_half_start) begin
      fetch_active <= (reg_words != {FTD_CH_ADDR_W{1'b0}});
      fetch_word <= {FTD_CH_ADDR_W{1'b0}};
      inflight <= FETCH_NONE;
      inflight_odd_first <= 1'b0;
      ftd_bm_read_done <= 1'b0;
    end else begin
      inflight <= fetch_count;
      inflight_odd_first <= fetch_odd;
      ftd_bm_read_done <= 1'b0;
      if (fetch_count != FETCH_NONE) begin
        fetch_word <= fetch_end;
        if (fetch_end == reg_words) begin
          fetch_active <= 1'b0;
          ftd_bm_read_done <= 1'b1;
        end
      end
    end
  end

  // Move the buffer pointers modulo six
  assign write_next = (write_ptr == PTR_LAST) ? {PTR_W{1'b0}} : write_ptr + 1'b1;
  assign read_plus_one = (read_ptr == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr + 1'b1;
  assign read_plus_two = (read_plus_one == PTR_LAST) ? {PTR_W{1'b0}} : read_plus_one + 1'b1;
  assign read_advanced = (pop_count == FETCH_TWO) ? read_plus_two :
      (pop_count == FETCH_ONE) ? read_plus_one : read_ptr;
  assign push_first = inflight_odd_first ? odd_data : even_data;
  assign push_second = inflight_odd_first ? even_data : odd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
    end else begin
      if (inflight == FETCH_TWO) begin
        write_ptr <= (write_next == PTR_LAST) ? {PTR_W{1'b0}} : write_next + 1'b1;
      end else if (inflight == FETCH_ONE) begin
        write_ptr <= write_next;
      end
      read_ptr <= read_advanced;
      count <= count + {{(COUNT_W - FETCH_W) {1'b0}}, inflight} -
          {{(COUNT_W - FETCH_W) {1'b0}}, pop_count};
    end
  end

  // Store the words that arrive, the lower word first
  always @(posedge clk) begin
    if (inflight != FETCH_NONE) begin
      buffer[write_ptr] <= push_first;
    end
    if (inflight == FETCH_TWO) begin
      buffer[write_next] <= push_second;
    end
  end

  // Take three words from the head
  assign window = {buffer[read_plus_two], buffer[read_plus_one], buffer[read_ptr]};

  // Step the puncture phase over the pair and the next pair
  assign phase_high = (phase == ftd_csr_punct_period) ? {FTD_BM_PHASE_W{1'b0}} : phase + 1'b1;
  assign next_phase = (phase_high == ftd_csr_punct_period) ? {FTD_BM_PHASE_W{1'b0}} :
      phase_high + 1'b1;
  assign next_phase_high = (next_phase == ftd_csr_punct_period) ? {FTD_BM_PHASE_W{1'b0}} :
      next_phase + 1'b1;

  // Lay out the pair that is loaded next
  // The layout is registered a pair ahead, so the symbol count and the
  // offsets come from flops when the pair is cut out of the window.
  assign layout_phase = ftd_seq_half_start ? {FTD_BM_PHASE_W{1'b0}} : next_phase;
  assign layout_phase_high = ftd_seq_half_start ?
      ((ftd_csr_punct_period == {FTD_BM_PHASE_W{1'b0}}) ? {FTD_BM_PHASE_W{1'b0}} : 2'd1) :
      next_phase_high;
  assign layout_c2 = ftd_seq_half_start ? ftd_seq_half_c2 : c2;
  assign layout_single = ftd_seq_half_start ?
      ((ftd_csr_n[FTD_N_W-1:1] == {PAIR_INDEX_W{1'b0}}) && ftd_csr_n[0]) :
      ((pair_index + 1'b1 == last_pair) && odd_n);
  assign layout_mask[0] = ftd_csr_punct_masks[layout_phase*FTD_OUTS_REG+:FTD_OUTS_REG];
  // Clear the high step of a single pair, which then takes no symbols
  assign layout_mask[1] = layout_single ? {FTD_OUTS_REG{1'b0}} :
      ftd_csr_punct_masks[layout_phase_high*FTD_OUTS_REG+:FTD_OUTS_REG];

  genvar step;
  generate
    for (step = 0; step < FTD_R4_STEPS; step = step + 1) begin : g_layout
      wire [FTD_BM_LANE_W-1:0] step_used;
      wire [FTD_BM_LANE_W-1:0] offset_r1;
      wire [FTD_BM_LANE_W-1:0] offset_r2;
      wire [FTD_BM_LANE_W-1:0] offset_r3;
      wire [USED_W-1:0] base;

      ftd_bm_layout u_layout (
          .mask(layout_mask[step]),
          .c2(layout_c2),
          .used(step_used),
          .offset_r1(offset_r1),
          .offset_r2(offset_r2),
          .offset_r3(offset_r3),
          .sent(layout_sent[OUTPUTS*step+:OUTPUTS]),
          .tx(layout_tx[FTD_BM_TX_W*step+:FTD_BM_TX_W])
      );

      assign layout_used[step] = {1'b0, step_used};
      if (step == 0) begin : g_base_low
        assign base = {USED_W{1'b0}};
      end else begin : g_base_high
        assign base = layout_used[step-1];
      end

      assign layout_offsets[(OUTPUTS*step+0)*OFFSET_W+:OFFSET_W] = base;
      assign layout_offsets[(OUTPUTS*step+1)*OFFSET_W+:OFFSET_W] = base + {1'b0, offset_r1};
      assign layout_offsets[(OUTPUTS*step+2)*OFFSET_W+:OFFSET_W] = base + {1'b0, offset_r2};
      assign layout_offsets[(OUTPUTS*step+3)*OFFSET_W+:OFFSET_W] = base + {1'b0, offset_r3};
    end
  endgenerate

  assign layout_pair_used = layout_used[0] + layout_used[1];

  // Wait until the words that the pair reaches into are in
  assign end_lane = {{(END_W - FTD_BM_LANE_W) {1'b0}}, lane} + {{(END_W - USED_W) {1'b0}}, used};
  assign words_needed = end_lane[END_W-1:FTD_BM_LANE_W] +
      {{(FETCH_W - 1) {1'b0}}, (end_lane[FTD_BM_LANE_W-1:0] != {FTD_BM_LANE_W{1'b0}})};
  assign have_words = {{(COUNT_W - FETCH_W) {1'b0}}, words_needed} <= count;
  assign advance = step_active && have_words && (!ftd_bm_pair_valid || ftd_bm_pair_ready);
  assign pop_count = advance ? end_lane[END_W-1:FTD_BM_LANE_W] : FETCH_NONE;
  assign is_last = (pair_index == last_pair);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_active <= 1'b0;
      c2 <= 1'b0;
      pair_index <= {PAIR_INDEX_W{1'b0}};
      last_pair <= {PAIR_INDEX_W{1'b0}};
      odd_n <= 1'b0;
      phase <= {FTD_BM_PHASE_W{1'b0}};
      lane <= {FTD_BM_LANE_W{1'b0}};
      used <= {USED_W{1'b0}};
      single <= 1'b0;
      offsets <= {(PAIR_OUTPUTS * OFFSET_W) {1'b0}};
      sent <= {PAIR_OUTPUTS{1'b0}};
      tx <= {FTD_R4_PAIR_TX_W{1'b0}};
    end else if (ftd_seq_half_start || advance) begin
      if (ftd_seq_half_start) begin
        step_active <= 1'b1;
        c2 <= ftd_seq_half_c2;
        pair_index <= {PAIR_INDEX_W{1'b0}};
        last_pair <= ftd_csr_n[FTD_N_W-1:1] - !ftd_csr_n[0];
        odd_n <= ftd_csr_n[0];
        phase <= {FTD_BM_PHASE_W{1'b0}};
        lane <= {FTD_BM_LANE_W{1'b0}};
      end else begin
        pair_index <= pair_index + 1'b1;
        phase <= next_phase;
        lane <= end_lane[FTD_BM_LANE_W-1:0];
        if (is_last) begin
          step_active <= 1'b0;
        end
      end
      used <= layout_pair_used;
      single <= layout_single;
      offsets <= layout_offsets;
      sent <= layout_sent;
      tx <= layout_tx;
    end
  end

  // Cut the pair's symbols out of three words
  genvar output_index;
  generate
    for (
        output_index = 0; output_index < PAIR_OUTPUTS; output_index = output_index + 1
    ) begin : g_output
      wire [  INDEX_W-1:0] symbol_index;
      wire [FTD_LLR_W-1:0] symbol;
      reg  [FTD_LLR_W-1:0] value;

      assign symbol_index = {{(INDEX_W - FTD_BM_LANE_W) {1'b0}}, lane} +
          {{(INDEX_W - OFFSET_W) {1'b0}}, offsets[output_index*OFFSET_W+:OFFSET_W]};
      assign symbol = window[symbol_index*FTD_LLR_W+:FTD_LLR_W];

      always @(posedge clk) begin
        if (advance) begin
          value <= sent[output_index] ? symbol : {FTD_LLR_W{1'b0}};
        end
      end

      assign values[output_index*FTD_LLR_W+:FTD_LLR_W] = value;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_bm_pair_valid <= 1'b0;
    end else if (ftd_seq_half_start) begin
      ftd_bm_pair_valid <= 1'b0;
    end else if (advance) begin
      ftd_bm_pair_valid <= 1'b1;
    end else if (ftd_bm_pair_ready) begin
      ftd_bm_pair_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      ftd_bm_pair_tx <= tx;
      out_index <= pair_index;
      ftd_bm_pair_single <= single;
      ftd_bm_pair_last <= is_last;
    end
  end

  // Gather each value of both steps
  assign ftd_bm_pair_rs = {values[4*FTD_LLR_W+:FTD_LLR_W], values[0*FTD_LLR_W+:FTD_LLR_W]};
  assign ftd_bm_pair_r1 = {values[5*FTD_LLR_W+:FTD_LLR_W], values[1*FTD_LLR_W+:FTD_LLR_W]};
  assign ftd_bm_pair_r2 = {values[6*FTD_LLR_W+:FTD_LLR_W], values[2*FTD_LLR_W+:FTD_LLR_W]};
  assign ftd_bm_pair_r3 = {values[7*FTD_LLR_W+:FTD_LLR_W], values[3*FTD_LLR_W+:FTD_LLR_W]};
  assign ftd_bm_pair_k = {out_index, 1'b0};

  assign ftd_bm_read_busy = step_active || ftd_bm_pair_valid;

endmodule
