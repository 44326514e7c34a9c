// Profile apply checks and lengths

module ftd_csr_apply (
    clk,
    rst_n,
    start,
    shared,
    disabling,
    quiesced,
    table_loaded,
    n,
    feedback_lsb_a,
    feedback_lsb_b,
    punct_masks,
    punct_period,
    tail_mask,
    marker_len,
    kappa,
    acq_len,
    iter_max,
    corr_high,
    conf_count,
    miss_limit,
    derand_en,
    derand_len,
    crc_wide,
    crc_poly_high,
    crc_init_high,
    gain_avg,
    base,
    other_valid,
    other_base,
    other_end,
    other_n,
    done,
    error,
    reg_len,
    cw_len
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_regs.vh"

  localparam integer CHECKS = 13;
  localparam integer BASE_W = FTD_PROF_SLOT_BASE_W;
  localparam integer WORD_W = BASE_W + 1;
  localparam integer PERIOD_W = FTD_PUNCT_PERIOD_W + 1;
  localparam integer PHASE_COUNT_W = 3;
  localparam integer PERIOD_SUM_W = 5;
  localparam integer BIT_INDEX_W = 4;
  localparam integer STATE_W = 3;
  localparam integer CORR_HIGH_W = FTD_CORR_FIELD_W - FTD_CORR_W;
  localparam integer CRC_HIGH_W = FTD_CRC_W - FTD_CRC_NARROW_W;

  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_ENCODE = 3'd1;
  localparam [STATE_W-1:0] S_DIVIDE = 3'd2;
  localparam [STATE_W-1:0] S_SUM = 3'd3;
  localparam [STATE_W-1:0] S_CODEWORD = 3'd4;
  localparam [STATE_W-1:0] S_FINISH = 3'd5;

  localparam [FTD_N_W-1:0] N_LOW = FTD_N_MIN[FTD_N_W-1:0];
  localparam [FTD_N_W-1:0] N_HIGH = FTD_N_MAX[FTD_N_W-1:0];
  localparam [FTD_MARKER_LEN_W-1:0] MARKER_LOW = FTD_MARKER_MIN[FTD_MARKER_LEN_W-1:0];
  localparam [FTD_MARKER_LEN_W-1:0] MARKER_HIGH = FTD_MARKER_MAX[FTD_MARKER_LEN_W-1:0];
  localparam [FTD_ACQ_W-1:0] ACQ_HIGH = FTD_ACQ_MAX[FTD_ACQ_W-1:0];
  localparam [FTD_ITER_W-1:0] ITER_HIGH = FTD_ITER_MAX[FTD_ITER_W-1:0];
  localparam [FTD_GAIN_AVG_W-1:0] AVG_HIGH = FTD_GAIN_AVG_MAX[FTD_GAIN_AVG_W-1:0];
  localparam [FTD_CONF_W-1:0] CONF_HIGH = FTD_CONF_MAX[FTD_CONF_W-1:0];
  localparam [FTD_LFSR_LEN_W-1:0] DERAND_HIGH = FTD_LFSR_W[FTD_LFSR_LEN_W-1:0];
  localparam [WORD_W-1:0] WORDS_IN_RAM = FTD_PI_WORDS[WORD_W-1:0];
  localparam integer TOP_BIT_INT = FTD_N_W - 1;
  localparam [BIT_INDEX_W-1:0] TOP_BIT = TOP_BIT_INT[BIT_INDEX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire shared;
  input wire disabling;
  input wire quiesced;
  input wire table_loaded;
  input wire [FTD_N_W-1:0] n;
  input wire feedback_lsb_a;
  input wire feedback_lsb_b;
  input wire [FTD_BM_MASKS_W-1:0] punct_masks;
  input wire [FTD_PUNCT_PERIOD_W-1:0] punct_period;
  input wire [FTD_OUTS_TAIL-1:0] tail_mask;
  input wire [FTD_MARKER_LEN_W-1:0] marker_len;
  input wire [FTD_KAPPA_W-1:0] kappa;
  input wire [FTD_ACQ_W-1:0] acq_len;
  input wire [FTD_ITER_W-1:0] iter_max;
  input wire [FTD_CORR_ENTRIES*CORR_HIGH_W-1:0] corr_high;
  input wire [FTD_CONF_W-1:0] conf_count;
  input wire [FTD_MISS_W-1:0] miss_limit;
  input wire derand_en;
  input wire [FTD_LFSR_LEN_W-1:0] derand_len;
  input wire crc_wide;
  input wire [CRC_HIGH_W-1:0] crc_poly_high;
  input wire [CRC_HIGH_W-1:0] crc_init_high;
  input wire [FTD_GAIN_AVG_W-1:0] gain_avg;
  input wire [BASE_W-1:0] base;
  input wire other_valid;
  input wire [BASE_W-1:0] other_base;
  input wire [WORD_W-1:0] other_end;
  input wire [FTD_N_W-1:0] other_n;
  output wire done;
  output reg [FTD_APPLY_ERR_W-1:0] error;
  output reg [FTD_CW_W-1:0] reg_len;
  output reg [FTD_CW_W-1:0] cw_len;

  reg [STATE_W-1:0] state;
  reg quiesce_failed;
  reg [CHECKS:1] failed;
  reg [FTD_APPLY_ERR_W-1:0] first_failed;
  reg [CHECKS:1] checked;
  wire [FTD_CORR_ENTRIES-1:0] corr_oversize;
  integer check;

  // Puncture counts
  wire [PERIOD_W-1:0] period;
  wire [PHASE_COUNT_W-1:0] phase_count[0:FTD_PERIOD_MAX-1];
  wire [PERIOD_SUM_W-1:0] period_sum;
  wire [PERIOD_SUM_W-1:0] period_limit;
  wire [PERIOD_SUM_W-1:0] leading_sum[0:FTD_PERIOD_MAX-1];
  wire [PHASE_COUNT_W:0] tail_count;
  reg [PERIOD_SUM_W-1:0] period_sum_q;

  // Division of N by the period
  reg [BIT_INDEX_W-1:0] bit_index;
  reg [FTD_PUNCT_PERIOD_W-1:0] remainder;
  wire [PERIOD_W-1:0] remainder_shifted;
  wire take;
  reg [FTD_CW_W-1:0] product;

  // Region of the slot against the RAM and the other slot
  wire [WORD_W-1:0] region_words;
  wire [WORD_W-1:0] region_end;
  wire region_past;
  wire region_overlap;
  wire region_same;

  assign region_words = {1'b0, n[FTD_N_W-1:FTD_PI_SLOT_W]} +
      {{(WORD_W - 1) {1'b0}}, |n[FTD_PI_SLOT_W-1:0]};
  assign region_end = {1'b0, base} + region_words;
  assign region_past = region_end > WORDS_IN_RAM;
  assign region_overlap = ({1'b0, base} < other_end) && ({1'b0, other_base} < region_end);
  assign region_same = (base == other_base) && (n == other_n);

  // Flag correction entries over four bits
  genvar corr_entry;
  generate
    for (corr_entry = 0; corr_entry < FTD_CORR_ENTRIES; corr_entry = corr_entry + 1) begin : g_corr
      assign corr_oversize[corr_entry] =
          corr_high[corr_entry*CORR_HIGH_W+:CORR_HIGH_W] != {CORR_HIGH_W{1'b0}};
    end
  endgenerate

  // Count the symbols of each phase in use
  genvar phase;
  generate
    for (phase = 0; phase < FTD_PERIOD_MAX; phase = phase + 1) begin : g_phase
      wire [FTD_OUTS_REG-1:0] mask;

      assign mask = punct_masks[phase*FTD_OUTS_REG+:FTD_OUTS_REG];
      assign phase_count[phase] = ({2'b00, mask[0]} + {2'b00, mask[1]}) +
          ({2'b00, mask[2]} + {2'b00, mask[3]}) +
          ({2'b00, mask[4]} + {2'b00, mask[5]} + {2'b00, mask[6]});

      if (phase == 0) begin : g_first
        assign leading_sum[phase] = {PERIOD_SUM_W{1'b0}};
      end else begin : g_next
        assign leading_sum[phase] = leading_sum[phase-1] + {2'b00, phase_count[phase-1]};
      end
    end
  endgenerate

  assign period = {1'b0, punct_period} + 1'b1;
  assign period_sum = leading_sum[punct_period] + {2'b00, phase_count[punct_period]};
  assign period_limit = {period, 2'b00} + {1'b0, period, 1'b0};

  assign tail_count = ({3'b000, tail_mask[0]} + {3'b000, tail_mask[1]}) +
      ({3'b000, tail_mask[2]} + {3'b000, tail_mask[3]}) +
      ({3'b000, tail_mask[4]} + {3'b000, tail_mask[5]}) +
      ({3'b000, tail_mask[6]} + {3'b000, tail_mask[7]});

  // Judge the quiesce state when the apply is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_failed <= 1'b0;
    end else if (start) begin
      quiesce_failed <= !quiesced;
    end
  end

  // Evaluate the other checks in the encode cycle
  // The profile inputs come from the held slot and no register write is
  // taken during an apply, so they hold the values of the start cycle. Only
  // the quiesce state can move, and it was sampled at the start.
  always @(*) begin
    failed = {CHECKS{1'b0}};
    failed[FTD_APPLY_NOT_QUIESCED] = quiesce_failed;
    failed[FTD_APPLY_NO_TABLE] = !table_loaded;
    failed[FTD_APPLY_BAD_N] = (n < N_LOW) || (n > N_HIGH);
    failed[FTD_APPLY_BAD_POLY] = !feedback_lsb_a || !feedback_lsb_b;
    failed[FTD_APPLY_BAD_PUNCT] = (period_sum > period_limit) || (period_sum == {PERIOD_SUM_W{1'b0}});
    failed[FTD_APPLY_BAD_MARKER] = (marker_len < MARKER_LOW) || (marker_len > MARKER_HIGH);
    failed[FTD_APPLY_BAD_DECODER] = (kappa == {FTD_KAPPA_W{1'b0}}) || (acq_len > ACQ_HIGH) ||
        (iter_max == {FTD_ITER_W{1'b0}}) || (iter_max > ITER_HIGH);
    failed[FTD_APPLY_BAD_CORR] = |corr_oversize;
    failed[FTD_APPLY_BAD_SYNC] = (conf_count == {FTD_CONF_W{1'b0}}) || (conf_count > CONF_HIGH) ||
        (miss_limit == {FTD_MISS_W{1'b0}});
    failed[FTD_APPLY_BAD_DERAND] = derand_en &&
        ((derand_len == {FTD_LFSR_LEN_W{1'b0}}) || (derand_len > DERAND_HIGH));
    failed[FTD_APPLY_BAD_CRC] = !crc_wide &&
        ((crc_poly_high != {CRC_HIGH_W{1'b0}}) || (crc_init_high != {CRC_HIGH_W{1'b0}}));
    failed[FTD_APPLY_BAD_GAIN] = gain_avg > AVG_HIGH;
    failed[FTD_APPLY_BAD_REGION] = region_past || (other_valid && region_overlap && !region_same);
  end

  // Select the checks this apply runs
  // A disabling apply runs the quiesce check alone, and the shared
  // registers are judged only when the apply takes them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked <= {CHECKS{1'b1}};
    end else if (start) begin
      checked <= {CHECKS{!disabling}};
      checked[FTD_APPLY_NOT_QUIESCED] <= 1'b1;
      if (!shared) begin
        checked[FTD_APPLY_BAD_MARKER] <= 1'b0;
        checked[FTD_APPLY_BAD_CORR]   <= 1'b0;
        checked[FTD_APPLY_BAD_SYNC]   <= 1'b0;
        checked[FTD_APPLY_BAD_GAIN]   <= 1'b0;
      end
    end
  end

  // Report the lowest failed check
  always @(*) begin
    first_failed = FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0];
    for (check = CHECKS; check >= 1; check = check - 1) begin
      if (failed[check] && checked[check]) begin
        first_failed = check[FTD_APPLY_ERR_W-1:0];
      end
    end
  end

  // Restoring division, folding each quotient bit into the product with the period sum
  assign remainder_shifted = {remainder, n[bit_index]};
  assign take = remainder_shifted >= period;

  // Sequence the apply
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      error <= FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0];
      bit_index <= {BIT_INDEX_W{1'b0}};
      remainder <= {FTD_PUNCT_PERIOD_W{1'b0}};
      product <= {FTD_CW_W{1'b0}};
      period_sum_q <= {PERIOD_SUM_W{1'b0}};
      reg_len <= {FTD_CW_W{1'b0}};
      cw_len <= {FTD_CW_W{1'b0}};
    end else begin
      case (state)
        S_IDLE: begin
          if (start) state <= S_ENCODE;
        end

        S_ENCODE: begin
          error <= first_failed;
          period_sum_q <= period_sum;
          bit_index <= TOP_BIT;
          remainder <= {FTD_PUNCT_PERIOD_W{1'b0}};
          product <= {FTD_CW_W{1'b0}};
          state <= ((failed & checked) != {CHECKS{1'b0}}) ? S_FINISH : S_DIVIDE;
        end

        S_DIVIDE: begin
          remainder <= take ? remainder_shifted[FTD_PUNCT_PERIOD_W-1:0] - period[FTD_PUNCT_PERIOD_W-1:0] :
              remainder_shifted[FTD_PUNCT_PERIOD_W-1:0];
          product <= {product[FTD_CW_W-2:0], 1'b0} +
              (take ? {{(FTD_CW_W - PERIOD_SUM_W) {1'b0}}, period_sum_q} : {FTD_CW_W{1'b0}});
          bit_index <= bit_index - 1'b1;
          if (bit_index == {BIT_INDEX_W{1'b0}}) state <= S_SUM;
        end

        S_SUM: begin
          reg_len <= product + {{(FTD_CW_W - PERIOD_SUM_W) {1'b0}}, leading_sum[remainder]};
          state   <= S_CODEWORD;
        end

        S_CODEWORD: begin
          cw_len <= reg_len + {{(FTD_CW_W - PHASE_COUNT_W - 3) {1'b0}}, tail_count, 2'b00};
          state  <= S_FINISH;
        end

        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  assign done = state == S_FINISH;

endmodule
