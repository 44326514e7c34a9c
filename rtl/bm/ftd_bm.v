// Channel memory and step stream

module ftd_bm #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    ftd_csr_apply,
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

  localparam [FTD_CW_W-1:0] LANE_LAST = {
    {(FTD_CW_W - FTD_BM_LANE_W) {1'b0}}, {FTD_BM_LANE_W{1'b1}}
  };
  localparam [FTD_CW_W-1:0] COPY_LANE_LAST = {
    {(FTD_CW_W - COPY_LANE_W) {1'b0}}, {COPY_LANE_W{1'b1}}
  };

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  input wire [FTD_CW_W-1:0] ftd_csr_reg_len;
  input wire ftd_csr_derand_en;
  input wire [FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  input wire [FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  input wire [FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  input wire ftd_ring_copy_valid;
  input wire [STEPS*FTD_RING_WORD_W-1:0] ftd_ring_copy_data;
  input wire ftd_ring_copy_first;
  input wire ftd_ring_copy_last;
  input wire ftd_ring_copy_engine;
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

  // Copy word as taken
  reg copy_valid_s0;
  reg copy_first_s0;
  reg copy_last_s0;
  reg [COPY_W-1:0] copy_data_s0;
  reg [INDEX_W-1:0] word_count;
  wire [INDEX_W-1:0] word_index_s0;
  wire [LANES-1:0] flip_s0;
  wire [COPY_W-1:0] derand_s0;
  wire setup_busy;

  // Derandomized word
  reg copy_valid_s1;
  reg copy_last_s1;
  reg write_regular_s1;
  reg [INDEX_W-1:0] word_index_s1;
  reg [COPY_W-1:0] derand_s1;

  // Regular part size in copy words
  reg [INDEX_W-1:0] copy_words;
  wire [FTD_CW_W-1:0] copy_len_rounded;
  wire unused_rounding;
  wire read_busy;

  genvar lane;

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
      .ftd_csr_derand_en(ftd_csr_derand_en),
      .ftd_csr_derand_taps(ftd_csr_derand_taps),
      .ftd_csr_derand_seed(ftd_csr_derand_seed),
      .ftd_csr_derand_len(ftd_csr_derand_len),
      .word_valid(copy_valid_s0),
      .word_first(copy_first_s0),
      .word_flip(flip_s0),
      .setup_busy(setup_busy)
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

  // Size the regular part in copy words
  assign copy_len_rounded = ftd_csr_reg_len + COPY_LANE_LAST;
  assign unused_rounding  = ^copy_len_rounded[COPY_LANE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_words <= {INDEX_W{1'b0}};
    end else begin
      copy_words <= copy_len_rounded[FTD_CW_W-1:COPY_LANE_W];
    end
  end

  // Split off the tail
  ftd_bm_tail #(
      .RADIX(RADIX)
  ) u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_reg_len(ftd_csr_reg_len),
      .ftd_csr_tail_mask(ftd_csr_tail_mask),
      .word_valid(copy_valid_s1),
      .word_index(word_index_s1),
      .word_data(derand_s1),
      .word_last(copy_last_s1),
      .ftd_bm_load_done(ftd_bm_load_done),
      .ftd_bm_tail(ftd_bm_tail)
  );

  assign ftd_bm_busy = setup_busy || copy_valid_s0 || copy_valid_s1 || read_busy;

  generate
    if (RADIX == 2) begin : g_radix2
      wire read_en;
      wire [FTD_CH_ADDR_W-1:0] read_addr;
      wire unused_radix2;

      // Read the steps of a half
      ftd_bm_read u_read (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_csr_n(ftd_csr_n),
          .ftd_csr_punct_masks(ftd_csr_punct_masks),
          .ftd_csr_punct_period(ftd_csr_punct_period),
          .reg_words(copy_words),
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
      // Regular part size in channel words
      reg [FTD_CH_ADDR_W-1:0] reg_words;
      wire [FTD_CW_W-1:0] reg_len_rounded;
      wire unused_reg_rounding;

      // Bank ports
      wire even_read;
      wire [BANK_ADDR_W-1:0] even_addr;
      wire [FTD_RING_WORD_W-1:0] even_data;
      wire odd_read;
      wire [BANK_ADDR_W-1:0] odd_addr;
      wire [FTD_RING_WORD_W-1:0] odd_data;
      wire unused_radix4;

      // Size the regular part in channel words
      assign reg_len_rounded = ftd_csr_reg_len + LANE_LAST;
      assign unused_reg_rounding = ^reg_len_rounded[FTD_BM_LANE_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_words <= {FTD_CH_ADDR_W{1'b0}};
        end else begin
          reg_words <= reg_len_rounded[FTD_CW_W-1:FTD_BM_LANE_W];
        end
      end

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
          .ftd_csr_n(ftd_csr_n),
          .ftd_csr_punct_masks(ftd_csr_punct_masks),
          .ftd_csr_punct_period(ftd_csr_punct_period),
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
      assign unused_radix4 = ^{ftd_bm_step_ready, ftd_eng_ch_rdata};
    end
  endgenerate

endmodule
