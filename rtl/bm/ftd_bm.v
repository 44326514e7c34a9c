// Channel memory and step stream

module ftd_bm #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    ftd_csr_apply,
    ftd_csr_apply_slot,
    ftd_csr_n,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_tail_mask,
    ftd_csr_reg_len,
    ftd_csr_derand_en,
    ftd_csr_derand_taps,
    ftd_csr_derand_seed,
    ftd_csr_derand_len,
    ftd_ring_copy_valid,
    ftd_ring_copy_data,
    ftd_ring_copy_first,
    ftd_ring_copy_last,
    ftd_ring_copy_engine,
    ftd_seq_copy_slot,
    ftd_seq_decode_slot,
    ftd_bm_setup_busy,
    ftd_bm_load_done,
    ftd_bm_tail,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_bm_ch_en,
    ftd_bm_ch_we,
    ftd_bm_ch_addr,
    ftd_bm_ch_wdata,
    ftd_eng_ch_rdata,
    ftd_bm_step_valid,
    ftd_bm_step_ready,
    ftd_bm_step_rs,
    ftd_bm_step_r1,
    ftd_bm_step_r2,
    ftd_bm_step_r3,
    ftd_bm_step_tx,
    ftd_bm_step_k,
    ftd_bm_step_last,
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
    ftd_bm_busy
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  // Copy word geometry, 8 or 16 symbols
  // At radix-4 a copy word holds two channel words, so the copy index is a
  // bank address.
  localparam integer STEPS = RADIX / 2;
  localparam integer BANK_ADDR_W = FTD_R4_CH_BANK_ADDR_W;
  localparam integer LANES = STEPS * FTD_RING_LANES;
  localparam integer COPY_W = STEPS * FTD_RING_WORD_W;
  localparam integer COPY_LANE_W = FTD_BM_LANE_W + STEPS - 1;
  localparam integer INDEX_W = (RADIX == 4) ? BANK_ADDR_W : FTD_CH_ADDR_W;
  localparam integer SLOTS = FTD_ENG_SLOTS;

  localparam [FTD_CW_W-1:0] LANE_LAST = {
    {(FTD_CW_W - FTD_BM_LANE_W) {1'b0}}, {FTD_BM_LANE_W{1'b1}}
  };
  localparam [FTD_CW_W-1:0] COPY_LANE_LAST = {
    {(FTD_CW_W - COPY_LANE_W) {1'b0}}, {COPY_LANE_W{1'b1}}
  };

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply;
  input wire ftd_csr_apply_slot;
  input wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  input wire [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [SLOTS*FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [SLOTS*FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  input wire [SLOTS*FTD_CW_W-1:0] ftd_csr_reg_len;
  input wire [SLOTS-1:0] ftd_csr_derand_en;
  input wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  input wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  input wire [SLOTS*FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  input wire ftd_ring_copy_valid;
  input wire [STEPS*FTD_RING_WORD_W-1:0] ftd_ring_copy_data;
  input wire ftd_ring_copy_first;
  input wire ftd_ring_copy_last;
  input wire ftd_ring_copy_engine;
  input wire ftd_seq_copy_slot;
  input wire ftd_seq_decode_slot;
  output wire [SLOTS-1:0] ftd_bm_setup_busy;
  output wire ftd_bm_load_done;
  output wire [FTD_BM_TAIL_W-1:0] ftd_bm_tail;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  output wire ftd_bm_ch_en;
  output wire ftd_bm_ch_we;
  output wire [FTD_CH_ADDR_W-1:0] ftd_bm_ch_addr;
  output wire [FTD_RING_WORD_W-1:0] ftd_bm_ch_wdata;
  input wire [FTD_RING_WORD_W-1:0] ftd_eng_ch_rdata;
  output wire ftd_bm_step_valid;
  input wire ftd_bm_step_ready;
  output wire [FTD_LLR_W-1:0] ftd_bm_step_rs;
  output wire [FTD_LLR_W-1:0] ftd_bm_step_r1;
  output wire [FTD_LLR_W-1:0] ftd_bm_step_r2;
  output wire [FTD_LLR_W-1:0] ftd_bm_step_r3;
  output wire [FTD_BM_TX_W-1:0] ftd_bm_step_tx;
  output wire [FTD_N_W-1:0] ftd_bm_step_k;
  output wire ftd_bm_step_last;
  output wire ftd_bm_pair_valid;
  input wire ftd_bm_pair_ready;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_rs;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r1;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r2;
  output wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r3;
  output wire [FTD_R4_PAIR_TX_W-1:0] ftd_bm_pair_tx;
  output wire [FTD_N_W-1:0] ftd_bm_pair_k;
  output wire ftd_bm_pair_single;
  output wire ftd_bm_pair_last;
  output wire ftd_bm_read_done;
  output wire ftd_bm_busy;

  // Copy path profile, by the copy slot
  wire [FTD_OUTS_TAIL-1:0] copy_tail_mask;
  wire [FTD_CW_W-1:0] copy_reg_len;
  wire copy_derand_en;

  // Derandomizer set-up profile, by the slot being set up
  wire setup_select;
  wire [FTD_LFSR_W-1:0] setup_taps;
  wire [FTD_LFSR_W-1:0] setup_seed;
  wire [FTD_LFSR_LEN_W-1:0] setup_len;

  // Read path profile, by the decode slot
  wire [FTD_N_W-1:0] decode_n;
  wire [FTD_BM_MASKS_W-1:0] decode_punct_masks;
  wire [FTD_BM_PERIOD_W-1:0] decode_punct_period;

  // Copy word as taken
  reg copy_valid_s0;
  reg copy_first_s0;
  reg copy_last_s0;
  reg [COPY_W-1:0] copy_data_s0;
  reg [INDEX_W-1:0] word_count;
  wire [INDEX_W-1:0] word_index_s0;
  wire [LANES-1:0] flip_s0;
  wire [COPY_W-1:0] derand_s0;

  // Derandomized word
  reg copy_valid_s1;
  reg copy_last_s1;
  reg write_regular_s1;
  reg [INDEX_W-1:0] word_index_s1;
  reg [COPY_W-1:0] derand_s1;

  // Regular part size in copy words, per slot
  reg [SLOTS*INDEX_W-1:0] copy_words_slots;
  wire [INDEX_W-1:0] copy_words;
  wire [INDEX_W-1:0] decode_copy_words;
  wire read_busy;

  genvar lane;
  genvar slot;

  // Select each path's profile
  assign copy_tail_mask = ftd_csr_tail_mask[ftd_seq_copy_slot*FTD_OUTS_TAIL+:FTD_OUTS_TAIL];
  assign copy_reg_len = ftd_csr_reg_len[ftd_seq_copy_slot*FTD_CW_W+:FTD_CW_W];
  assign copy_derand_en = ftd_csr_derand_en[ftd_seq_copy_slot];
  assign setup_taps = ftd_csr_derand_taps[setup_select*FTD_LFSR_W+:FTD_LFSR_W];
  assign setup_seed = ftd_csr_derand_seed[setup_select*FTD_LFSR_W+:FTD_LFSR_W];
  assign setup_len = ftd_csr_derand_len[setup_select*FTD_LFSR_LEN_W+:FTD_LFSR_LEN_W];
  assign decode_n = ftd_csr_n[ftd_seq_decode_slot*FTD_N_W+:FTD_N_W];
  assign decode_punct_masks = ftd_csr_punct_masks[ftd_seq_decode_slot*FTD_BM_MASKS_W+:FTD_BM_MASKS_W];
  assign decode_punct_period = ftd_csr_punct_period[ftd_seq_decode_slot*FTD_BM_PERIOD_W+:FTD_BM_PERIOD_W];

  // Take this engine's copy words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_s0 <= 1'b0;
      copy_first_s0 <= 1'b0;
      copy_last_s0  <= 1'b0;
    end else begin
      copy_valid_s0 <= ftd_ring_copy_valid && ftd_ring_copy_engine;
      copy_first_s0 <= ftd_ring_copy_first;
      copy_last_s0  <= ftd_ring_copy_last;
    end
  end

  always @(posedge clk) begin
    copy_data_s0 <= ftd_ring_copy_data;
  end

  assign word_index_s0 = copy_first_s0 ? {INDEX_W{1'b0}} : word_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count <= {INDEX_W{1'b0}};
    end else if (copy_valid_s0) begin
      word_count <= word_index_s0 + 1'b1;
    end
  end

  // Derandomize the copy word
  ftd_bm_derand #(
      .LANES(LANES)
  ) u_derand (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply(ftd_csr_apply),
      .ftd_csr_apply_slot(ftd_csr_apply_slot),
      .ftd_csr_derand_en(copy_derand_en),
      .ftd_csr_derand_taps(setup_taps),
      .ftd_csr_derand_seed(setup_seed),
      .ftd_csr_derand_len(setup_len),
      .copy_slot(ftd_seq_copy_slot),
      .word_valid(copy_valid_s0),
      .word_first(copy_first_s0),
      .word_flip(flip_s0),
      .setup_select(setup_select),
      .setup_busy(ftd_bm_setup_busy)
  );

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [FTD_LLR_W-1:0] symbol;

      assign symbol = copy_data_s0[lane*FTD_LLR_W+:FTD_LLR_W];
      assign derand_s0[lane*FTD_LLR_W+:FTD_LLR_W] = flip_s0[lane] ? (~symbol + 1'b1) : symbol;
    end
  endgenerate

  // Mark words that hold regular symbols a stage early, to keep the compare
  // off the path into the RAM macros
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_s1 <= 1'b0;
      copy_last_s1 <= 1'b0;
      write_regular_s1 <= 1'b0;
    end else begin
      copy_valid_s1 <= copy_valid_s0;
      copy_last_s1 <= copy_valid_s0 && copy_last_s0;
      write_regular_s1 <= copy_valid_s0 && (word_index_s0 < copy_words);
    end
  end

  always @(posedge clk) begin
    word_index_s1 <= word_index_s0;
    derand_s1 <= derand_s0;
  end

  // Size the regular part of each slot in copy words
  // Each slot keeps its own size, because the copy slot switches with the
  // first copy word, one cycle before that word is compared with the size.
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [FTD_CW_W-1:0] copy_len_rounded;
      wire unused_rounding;

      assign copy_len_rounded = ftd_csr_reg_len[slot*FTD_CW_W+:FTD_CW_W] + COPY_LANE_LAST;
      assign unused_rounding  = ^copy_len_rounded[COPY_LANE_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          copy_words_slots[slot*INDEX_W+:INDEX_W] <= {INDEX_W{1'b0}};
        end else begin
          copy_words_slots[slot*INDEX_W+:INDEX_W] <= copy_len_rounded[FTD_CW_W-1:COPY_LANE_W];
        end
      end
    end
  endgenerate

  assign copy_words = copy_words_slots[ftd_seq_copy_slot*INDEX_W+:INDEX_W];
  assign decode_copy_words = copy_words_slots[ftd_seq_decode_slot*INDEX_W+:INDEX_W];

  // Split off the tail
  ftd_bm_tail #(
      .RADIX(RADIX)
  ) u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_reg_len(copy_reg_len),
      .ftd_csr_tail_mask(copy_tail_mask),
      .word_valid(copy_valid_s1),
      .word_index(word_index_s1),
      .word_data(derand_s1),
      .word_last(copy_last_s1),
      .ftd_bm_load_done(ftd_bm_load_done),
      .ftd_bm_tail(ftd_bm_tail)
  );

  assign ftd_bm_busy = ftd_bm_setup_busy[ftd_seq_decode_slot] || copy_valid_s0 || copy_valid_s1 || read_busy;

  generate
    if (RADIX == 2) begin : g_radix2
      wire read_en;
      wire [FTD_CH_ADDR_W-1:0] read_addr;
      wire unused_radix2;

      // Read the steps of a half
      ftd_bm_read u_read (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_csr_n(decode_n),
          .ftd_csr_punct_masks(decode_punct_masks),
          .ftd_csr_punct_period(decode_punct_period),
          .reg_words(decode_copy_words),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .read_en(read_en),
          .read_addr(read_addr),
          .read_data(ftd_eng_ch_rdata),
          .ftd_bm_step_valid(ftd_bm_step_valid),
          .ftd_bm_step_ready(ftd_bm_step_ready),
          .ftd_bm_step_rs(ftd_bm_step_rs),
          .ftd_bm_step_r1(ftd_bm_step_r1),
          .ftd_bm_step_r2(ftd_bm_step_r2),
          .ftd_bm_step_r3(ftd_bm_step_r3),
          .ftd_bm_step_tx(ftd_bm_step_tx),
          .ftd_bm_step_k(ftd_bm_step_k),
          .ftd_bm_step_last(ftd_bm_step_last),
          .ftd_bm_read_busy(read_busy)
      );

      // Share the RAM port
      // The copy-in and the halves of a frame never overlap, so the port needs no
      // arbitration.
      assign ftd_bm_ch_en = write_regular_s1 || read_en;
      assign ftd_bm_ch_we = write_regular_s1;
      assign ftd_bm_ch_addr = write_regular_s1 ? word_index_s1 : read_addr;
      assign ftd_bm_ch_wdata = derand_s1;

      // Tie off the pair stream
      assign ftd_bm_pair_valid = 1'b0;
      assign ftd_bm_pair_rs = {FTD_R4_PAIR_LLR_W{1'b0}};
      assign ftd_bm_pair_r1 = {FTD_R4_PAIR_LLR_W{1'b0}};
      assign ftd_bm_pair_r2 = {FTD_R4_PAIR_LLR_W{1'b0}};
      assign ftd_bm_pair_r3 = {FTD_R4_PAIR_LLR_W{1'b0}};
      assign ftd_bm_pair_tx = {FTD_R4_PAIR_TX_W{1'b0}};
      assign ftd_bm_pair_k = {FTD_N_W{1'b0}};
      assign ftd_bm_pair_single = 1'b0;
      assign ftd_bm_pair_last = 1'b0;
      assign ftd_bm_read_done = 1'b0;
      assign unused_radix2 = ftd_bm_pair_ready;
    end else begin : g_radix4
      // Regular part size in channel words, per slot
      reg [SLOTS*FTD_CH_ADDR_W-1:0] reg_words_slots;
      wire [FTD_CH_ADDR_W-1:0] reg_words;

      // Bank ports
      wire even_read;
      wire [BANK_ADDR_W-1:0] even_addr;
      wire [FTD_RING_WORD_W-1:0] even_data;
      wire odd_read;
      wire [BANK_ADDR_W-1:0] odd_addr;
      wire [FTD_RING_WORD_W-1:0] odd_data;
      wire unused_radix4;

      // Size the regular part of each slot in channel words
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_words
        wire [FTD_CW_W-1:0] reg_len_rounded;
        wire unused_reg_rounding;

        assign reg_len_rounded = ftd_csr_reg_len[slot*FTD_CW_W+:FTD_CW_W] + LANE_LAST;
        assign unused_reg_rounding = ^reg_len_rounded[FTD_BM_LANE_W-1:0];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            reg_words_slots[slot*FTD_CH_ADDR_W+:FTD_CH_ADDR_W] <= {FTD_CH_ADDR_W{1'b0}};
          end else begin
            reg_words_slots[slot*FTD_CH_ADDR_W+:FTD_CH_ADDR_W] <= reg_len_rounded[FTD_CW_W-1:FTD_BM_LANE_W];
          end
        end
      end

      assign reg_words = reg_words_slots[ftd_seq_decode_slot*FTD_CH_ADDR_W+:FTD_CH_ADDR_W];

      // Store even and odd words in two banks
      // A copy word holds channel words 2j and 2j + 1, so both banks are
      // written at address j.
      ftd_ram_1r1w #(
          .WIDTH(FTD_RING_WORD_W),
          .DEPTH(FTD_R4_CH_BANK_WORDS),
          .ADDR_WIDTH(BANK_ADDR_W)
      ) u_even_bank (
          .clk(clk),
          .re(even_read),
          .raddr(even_addr),
          .rdata(even_data),
          .we(write_regular_s1),
          .waddr(word_index_s1),
          .wdata(derand_s1[0+:FTD_RING_WORD_W])
      );

      ftd_ram_1r1w #(
          .WIDTH(FTD_RING_WORD_W),
          .DEPTH(FTD_R4_CH_BANK_WORDS),
          .ADDR_WIDTH(BANK_ADDR_W)
      ) u_odd_bank (
          .clk(clk),
          .re(odd_read),
          .raddr(odd_addr),
          .rdata(odd_data),
          .we(write_regular_s1),
          .waddr(word_index_s1),
          .wdata(derand_s1[FTD_RING_WORD_W+:FTD_RING_WORD_W])
      );

      // Read the pairs of a half
      ftd_bm_read_radix4 u_read (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_csr_n(decode_n),
          .ftd_csr_punct_masks(decode_punct_masks),
          .ftd_csr_punct_period(decode_punct_period),
          .reg_words(reg_words),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .even_read(even_read),
          .even_addr(even_addr),
          .even_data(even_data),
          .odd_read(odd_read),
          .odd_addr(odd_addr),
          .odd_data(odd_data),
          .ftd_bm_pair_valid(ftd_bm_pair_valid),
          .ftd_bm_pair_ready(ftd_bm_pair_ready),
          .ftd_bm_pair_rs(ftd_bm_pair_rs),
          .ftd_bm_pair_r1(ftd_bm_pair_r1),
          .ftd_bm_pair_r2(ftd_bm_pair_r2),
          .ftd_bm_pair_r3(ftd_bm_pair_r3),
          .ftd_bm_pair_tx(ftd_bm_pair_tx),
          .ftd_bm_pair_k(ftd_bm_pair_k),
          .ftd_bm_pair_single(ftd_bm_pair_single),
          .ftd_bm_pair_last(ftd_bm_pair_last),
          .ftd_bm_read_done(ftd_bm_read_done),
          .ftd_bm_read_busy(read_busy)
      );

      // Tie off the step stream and the shared channel RAM port
      assign ftd_bm_step_valid = 1'b0;
      assign ftd_bm_step_rs = {FTD_LLR_W{1'b0}};
      assign ftd_bm_step_r1 = {FTD_LLR_W{1'b0}};
      assign ftd_bm_step_r2 = {FTD_LLR_W{1'b0}};
      assign ftd_bm_step_r3 = {FTD_LLR_W{1'b0}};
      assign ftd_bm_step_tx = {FTD_BM_TX_W{1'b0}};
      assign ftd_bm_step_k = {FTD_N_W{1'b0}};
      assign ftd_bm_step_last = 1'b0;
      assign ftd_bm_ch_en = 1'b0;
      assign ftd_bm_ch_we = 1'b0;
      assign ftd_bm_ch_addr = {FTD_CH_ADDR_W{1'b0}};
      assign ftd_bm_ch_wdata = {FTD_RING_WORD_W{1'b0}};
      assign unused_radix4 = ^{ftd_bm_step_ready, ftd_eng_ch_rdata, decode_copy_words};
    end
  endgenerate

endmodule
