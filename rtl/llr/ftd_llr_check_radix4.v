// CRC, re-encoder and decision packer for pairs

module ftd_llr_check_radix4 (
    clk,
    rst_n,
    ftd_seq_half_start,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_llr_ro_out_valid,
    ftd_llr_ro_out_data,
    ftd_llr_dw_valid,
    ftd_llr_dw_addr,
    ftd_llr_dw_data,
    ftd_llr_check_done,
    ftd_llr_crc_pass,
    ftd_llr_errors
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"
  `include "ftd_radix4_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_seq_half_start;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_PUNCT_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire ftd_csr_crc_en;
  input wire ftd_csr_crc_wide;
  input wire [FTD_CRC_W-1:0] ftd_csr_crc_poly;
  input wire [FTD_CRC_W-1:0] ftd_csr_crc_init;
  input wire ftd_llr_ro_out_valid;
  input wire [FTD_R4_STEPS*FTD_LLR_RO_W-1:0] ftd_llr_ro_out_data;
  output reg ftd_llr_dw_valid;
  output reg [FTD_LLR_DEC_RAM_ADDR_W-1:0] ftd_llr_dw_addr;
  output reg [FTD_DEC_WORD_W-1:0] ftd_llr_dw_data;
  output reg ftd_llr_check_done;
  output reg ftd_llr_crc_pass;
  output reg [FTD_LLR_ERR_W-1:0] ftd_llr_errors;

  localparam [FTD_DEC_BIT_W-1:0] PAIR_WORD_END = {{(FTD_DEC_BIT_W - 1) {1'b1}}, 1'b0};
  localparam integer PAIR_ERR_W = FTD_LLR_ERR_STEP_W + 1;
  localparam [FTD_N_W-1:0] PAIR_STEP = 2;

  integer position;
  reg [FTD_DEC_BIT_W-1:0] position_bits;

  // Pair from the reorder buffer, low step at an even index
  wire decision_low;
  wire decision_high;
  wire [FTD_LLR_HARD_W-1:0] hard_low;
  wire [FTD_LLR_HARD_W-1:0] hard_high;
  reg [FTD_N_W-1:0] index;
  wire [FTD_N_W-1:0] last_index;
  wire has_high;
  wire last;
  wire [FTD_DEC_BIT_W-1:0] bit_low;
  wire [FTD_DEC_BIT_W-1:0] bit_high;

  reg [FTD_CRC_W-1:0] crc;
  wire feedback_low;
  wire [FTD_CRC_W-1:0] crc_low;
  wire feedback_high;
  wire [FTD_CRC_W-1:0] crc_high;

  reg [FTD_STATES_W-1:0] state;
  wire [FTD_STATES_W-1:0] state_mid;
  wire [FTD_STATES_W-1:0] state_end;
  reg [FTD_PUNCT_PERIOD_W-1:0] phase;
  wire [FTD_PUNCT_PERIOD_W-1:0] phase_high;
  wire [FTD_PUNCT_PERIOD_W-1:0] phase_next;
  wire [FTD_LABEL_W-1:0] label_low_zero;
  wire [FTD_LABEL_W-1:0] label_low_one;
  wire branch_low;
  wire [FTD_LABEL_W-1:0] label_low;
  wire [FTD_LABEL_W-1:0] label_high_zero;
  wire [FTD_LABEL_W-1:0] label_high_one;
  wire branch_high;
  wire [FTD_LABEL_W-1:0] label_high;
  wire [FTD_OUTS_REG-1:0] mask_low;
  wire [FTD_OUTS_REG-1:0] mask_high;
  wire [FTD_LLR_HARD_W-1:0] mismatch_low;
  wire [FTD_LLR_HARD_W-1:0] mismatch_high;
  wire [2*FTD_LLR_HARD_W-1:0] mismatch;

  reg [FTD_DEC_WORD_W-1:0] word;
  reg [FTD_DEC_WORD_W-1:0] word_next;

  reg count_valid_s1;
  reg count_last_s1;
  reg [PAIR_ERR_W-1:0] count_s1;
  reg [PAIR_ERR_W-1:0] count_next;
  integer bit_index;

  assign {decision_high, hard_high, decision_low, hard_low} = ftd_llr_ro_out_data;

  // Find the single step at an odd N
  assign last_index = ftd_csr_n - 1'b1;
  assign has_high = index != last_index;
  assign last = !has_high || (index + 1'b1 == last_index);
  assign bit_low = index[FTD_DEC_BIT_W-1:0];
  assign bit_high = bit_low + 1'b1;

  // Count pairs in natural order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= {FTD_N_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      index <= {FTD_N_W{1'b0}};
    end else if (ftd_llr_ro_out_valid) begin
      index <= index + PAIR_STEP;
    end
  end

  // Shift the CRC by both decisions, most significant bit first
  assign feedback_low = (ftd_csr_crc_wide ? crc[FTD_CRC_W-1] : crc[FTD_CRC16_W-1]) ^ decision_low;
  assign crc_low = feedback_low ? {crc[FTD_CRC_W-2:0], 1'b0} ^ ftd_csr_crc_poly :
      {crc[FTD_CRC_W-2:0], 1'b0};
  assign feedback_high = (ftd_csr_crc_wide ? crc_low[FTD_CRC_W-1] : crc_low[FTD_CRC16_W-1]) ^
      decision_high;
  assign crc_high = feedback_high ? {crc_low[FTD_CRC_W-2:0], 1'b0} ^ ftd_csr_crc_poly :
      {crc_low[FTD_CRC_W-2:0], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc <= {FTD_CRC_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      crc <= ftd_csr_crc_init;
    end else if (ftd_llr_ro_out_valid) begin
      crc <= has_high ? crc_high : crc_low;
    end
  end

  // Re-encode both steps through constituent 1
  assign label_low_zero = ftd_csr_labels_a[FTD_LABEL_W*(2*state)+:FTD_LABEL_W];
  assign label_low_one = ftd_csr_labels_a[FTD_LABEL_W*(2*state+1)+:FTD_LABEL_W];
  assign branch_low = label_low_zero[FTD_LABEL_U] != decision_low;
  assign label_low = branch_low ? label_low_one : label_low_zero;
  assign state_mid = {state[FTD_STATES_W-2:0], branch_low};

  assign label_high_zero = ftd_csr_labels_a[FTD_LABEL_W*(2*state_mid)+:FTD_LABEL_W];
  assign label_high_one = ftd_csr_labels_a[FTD_LABEL_W*(2*state_mid+1)+:FTD_LABEL_W];
  assign branch_high = label_high_zero[FTD_LABEL_U] != decision_high;
  assign label_high = branch_high ? label_high_one : label_high_zero;
  assign state_end = has_high ? {state_mid[FTD_STATES_W-2:0], branch_high} : state_mid;

  // Step the puncture phase twice
  assign phase_high = (phase == ftd_csr_punct_period) ? {FTD_PUNCT_PERIOD_W{1'b0}} : phase + 1'b1;
  assign phase_next = (phase_high == ftd_csr_punct_period) ? {FTD_PUNCT_PERIOD_W{1'b0}} :
      phase_high + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {FTD_STATES_W{1'b0}};
      phase <= {FTD_PUNCT_PERIOD_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      state <= {FTD_STATES_W{1'b0}};
      phase <= {FTD_PUNCT_PERIOD_W{1'b0}};
    end else if (ftd_llr_ro_out_valid) begin
      state <= state_end;
      phase <= phase_next;
    end
  end

  // Compare the transmitted symbols with the re-encoded bits
  assign mask_low = ftd_csr_punct_masks[FTD_OUTS_REG*phase+:FTD_OUTS_REG];
  assign mismatch_low[FTD_LLR_HARD_SYS] = mask_low[FTD_MASK_SYS] &&
      (hard_low[FTD_LLR_HARD_SYS] != decision_low);
  assign mismatch_low[FTD_LLR_HARD_P1] = mask_low[FTD_MASK_P1A] &&
      (hard_low[FTD_LLR_HARD_P1] != label_low[FTD_LABEL_P1]);
  assign mismatch_low[FTD_LLR_HARD_P2] = mask_low[FTD_MASK_P2A] &&
      (hard_low[FTD_LLR_HARD_P2] != label_low[FTD_LABEL_P2]);
  assign mismatch_low[FTD_LLR_HARD_P3] = mask_low[FTD_MASK_P3A] &&
      (hard_low[FTD_LLR_HARD_P3] != label_low[FTD_LABEL_P3]);

  assign mask_high = ftd_csr_punct_masks[FTD_OUTS_REG*phase_high+:FTD_OUTS_REG];
  assign mismatch_high[FTD_LLR_HARD_SYS] = has_high && mask_high[FTD_MASK_SYS] &&
      (hard_high[FTD_LLR_HARD_SYS] != decision_high);
  assign mismatch_high[FTD_LLR_HARD_P1] = has_high && mask_high[FTD_MASK_P1A] &&
      (hard_high[FTD_LLR_HARD_P1] != label_high[FTD_LABEL_P1]);
  assign mismatch_high[FTD_LLR_HARD_P2] = has_high && mask_high[FTD_MASK_P2A] &&
      (hard_high[FTD_LLR_HARD_P2] != label_high[FTD_LABEL_P2]);
  assign mismatch_high[FTD_LLR_HARD_P3] = has_high && mask_high[FTD_MASK_P3A] &&
      (hard_high[FTD_LLR_HARD_P3] != label_high[FTD_LABEL_P3]);

  assign mismatch = {mismatch_high, mismatch_low};

  // Count mismatches of the pair
  always @(*) begin
    count_next = {PAIR_ERR_W{1'b0}};
    for (bit_index = 0; bit_index < 2 * FTD_LLR_HARD_W; bit_index = bit_index + 1) begin
      count_next = count_next + {{(PAIR_ERR_W - 1) {1'b0}}, mismatch[bit_index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_s1 <= 1'b0;
      count_last_s1  <= 1'b0;
    end else begin
      count_valid_s1 <= ftd_llr_ro_out_valid && !ftd_seq_half_start;
      count_last_s1  <= ftd_llr_ro_out_valid && !ftd_seq_half_start && last;
    end
  end

  always @(posedge clk) begin
    count_s1 <= count_next;
  end

  // Accumulate the channel errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_errors <= {FTD_LLR_ERR_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      ftd_llr_errors <= {FTD_LLR_ERR_W{1'b0}};
    end else if (count_valid_s1) begin
      ftd_llr_errors <= ftd_llr_errors + {{(FTD_LLR_ERR_W - PAIR_ERR_W) {1'b0}}, count_s1};
    end
  end

  // Report the CRC once the last count is in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_check_done <= 1'b0;
      ftd_llr_crc_pass   <= 1'b0;
    end else if (ftd_seq_half_start) begin
      ftd_llr_check_done <= 1'b0;
      ftd_llr_crc_pass   <= 1'b0;
    end else begin
      ftd_llr_check_done <= count_last_s1;
      if (count_last_s1) begin
        ftd_llr_crc_pass <= ftd_csr_crc_en && (ftd_csr_crc_wide ? ~|crc : ~|crc[FTD_CRC16_W-1:0]);
      end
    end
  end

  // Pack decision 32j + i into bit 31 - i of word j
  // A pair never straddles two words, because it starts at an even index.
  always @(*) begin
    for (position = 0; position < FTD_DEC_WORD_W; position = position + 1) begin
      position_bits = position[FTD_DEC_BIT_W-1:0];
      if (bit_low == position_bits) begin
        word_next[FTD_DEC_WORD_W-1-position] = decision_low;
      end else if (has_high && bit_high == position_bits) begin
        word_next[FTD_DEC_WORD_W-1-position] = decision_high;
      end else if (bit_low == {FTD_DEC_BIT_W{1'b0}}) begin
        word_next[FTD_DEC_WORD_W-1-position] = 1'b0;
      end else begin
        word_next[FTD_DEC_WORD_W-1-position] = word[FTD_DEC_WORD_W-1-position];
      end
    end
  end

  always @(posedge clk) begin
    if (ftd_llr_ro_out_valid) begin
      word <= word_next;
    end
  end

  // Write a word when full and at the last pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_dw_valid <= 1'b0;
    end else begin
      ftd_llr_dw_valid <= ftd_llr_ro_out_valid && !ftd_seq_half_start &&
          (bit_low == PAIR_WORD_END || last);
    end
  end

  always @(posedge clk) begin
    ftd_llr_dw_addr <= index[FTD_N_W-1:FTD_DEC_BIT_W];
    ftd_llr_dw_data <= word_next;
  end

endmodule
